rtl/oc_pkg.sv
rtl/oc_burst_if.sv
rtl/oc_planwr_if.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_tables_if.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1rw.sv
rtl/oc_ram_1rw_tiled.sv
rtl/oc_place_prio.sv
rtl/oc_place_setup.sv
rtl/oc_place_occ.sv
rtl/oc_place_search.sv
rtl/oc_place_timeline.sv
rtl/oc_place.sv
dv/checkers/oc_place_checker.sv
dv/unit/oc_place/oc_place_tb_pkg.sv
dv/unit/oc_place/oc_place_bind.sv
dv/unit/oc_place/oc_place_tb.sv
