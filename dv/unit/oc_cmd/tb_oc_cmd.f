rtl/oc_pkg.sv
rtl/oc_tables_if.sv
rtl/oc_commit_if.sv
rtl/oc_termcmd_if.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_event_if.sv
rtl/oc_fifo.sv
rtl/oc_recip_div.sv
rtl/oc_cmd_tables.sv
rtl/oc_cmd_counters.sv
rtl/oc_axil_write.sv
rtl/oc_axil_read.sv
rtl/oc_cmd_regs.sv
rtl/oc_cmd_exec.sv
rtl/oc_cmd.sv
dv/checkers/oc_fifo_checker.sv
dv/checkers/oc_cmd_checker.sv
dv/unit/oc_cmd/oc_cmd_bind.sv
dv/unit/oc_cmd/oc_cmd_fifo_bind.sv
dv/unit/oc_cmd/tb_oc_cmd.sv
