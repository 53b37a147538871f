rtl/oc_pkg.sv
rtl/oc_planwr_if.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_event_if.sv
rtl/oc_fifo.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1rw.sv
rtl/oc_ram_1rw_tiled.sv
rtl/oc_out_first.sv
rtl/oc_out_walk.sv
rtl/oc_out_store.sv
rtl/oc_out_plan.sv
rtl/oc_out_list.sv
rtl/oc_out.sv
dv/checkers/oc_fifo_checker.sv
dv/checkers/oc_out_checker.sv
dv/checkers/oc_out_walk_checker.sv
dv/unit/oc_out/oc_out_tb_pkg.sv
dv/unit/oc_out/oc_out_bind.sv
dv/unit/oc_out/oc_out_tb.sv
