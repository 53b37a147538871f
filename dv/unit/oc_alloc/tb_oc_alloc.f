rtl/oc_pkg.sv
rtl/oc_alloc_pkg.sv
rtl/oc_scan_if.sv
rtl/oc_burst_if.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_tables_if.sv
rtl/oc_event_if.sv
rtl/oc_fifo.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1rw.sv
rtl/oc_ram_1rw_tiled.sv
rtl/oc_alloc_scan.sv
rtl/oc_alloc_cra.sv
rtl/oc_alloc_drr.sv
rtl/oc_alloc_pass.sv
rtl/oc_alloc.sv
dv/checkers/oc_alloc_checker.sv
dv/unit/oc_alloc/oc_alloc_tb_pkg.sv
dv/unit/oc_alloc/tb_oc_alloc.sv
