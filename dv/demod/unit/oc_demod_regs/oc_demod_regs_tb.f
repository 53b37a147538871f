rtl/demod/oc_demod_pkg.sv
rtl/demod/oc_demod_cfg_if.sv
rtl/demod/oc_demod_modcod_if.sv
rtl/demod/oc_demod_lookup_if.sv
rtl/demod/oc_demod_side_if.sv
rtl/demod/oc_demod_ref_if.sv
rtl/demod/oc_demod_event_if.sv
rtl/oc_fifo.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1r1w.sv
rtl/oc_ram_1r1w_tiled.sv
rtl/oc_ram_1r1w_mask.sv
rtl/oc_axil_write.sv
rtl/oc_axil_read.sv
rtl/demod/oc_demod_regs.sv
rtl/demod/oc_demod_plan_list.sv
rtl/demod/oc_demod_plan_close.sv
rtl/demod/oc_demod_plan.sv
dv/demod/checkers/oc_demod_regs_checker.sv
dv/demod/checkers/oc_demod_plan_checker.sv
dv/demod/checkers/oc_demod_binds_a.sv
dv/demod/unit/oc_demod_regs/oc_demod_regs_tb.sv
