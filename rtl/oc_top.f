rtl/oc_pkg.sv
rtl/oc_alloc_pkg.sv
rtl/oc_burst_if.sv
rtl/oc_commit_if.sv
rtl/oc_esn0_if.sv
rtl/oc_event_if.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_planwr_if.sv
rtl/oc_scan_if.sv
rtl/oc_tables_if.sv
rtl/oc_termcmd_if.sv
rtl/oc_fifo.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1rw.sv
rtl/oc_ram_1rw_tiled.sv
rtl/oc_ram_1r1w.sv
rtl/oc_ram_1r1w_tiled.sv
rtl/oc_axil_write.sv
rtl/oc_axil_read.sv
rtl/oc_cmd_counters.sv
rtl/oc_cmd_exec.sv
rtl/oc_cmd_regs.sv
rtl/oc_cmd_tables.sv
rtl/oc_recip_div.sv
rtl/oc_cmd.sv
rtl/oc_term.sv
rtl/oc_mcs_bursts.sv
rtl/oc_mcs_decide.sv
rtl/oc_mcs_store.sv
rtl/oc_mcs.sv
rtl/oc_alloc_cra.sv
rtl/oc_alloc_scan.sv
rtl/oc_alloc_drr.sv
rtl/oc_alloc_pass.sv
rtl/oc_alloc.sv
rtl/oc_place_occ.sv
rtl/oc_place_prio.sv
rtl/oc_place_search.sv
rtl/oc_place_setup.sv
rtl/oc_place_timeline.sv
rtl/oc_place.sv
rtl/oc_seq_time.sv
rtl/oc_seq.sv
rtl/oc_out_first.sv
rtl/oc_out_list.sv
rtl/oc_out_plan.sv
rtl/oc_out_store.sv
rtl/oc_out_walk.sv
rtl/oc_out.sv
rtl/oc_top.sv
