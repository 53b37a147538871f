rtl/oc_pkg.sv
rtl/oc_esn0_if.sv
rtl/oc_scan_if.sv
rtl/oc_tables_if.sv
rtl/oc_event_if.sv
rtl/oc_fifo.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1r1w.sv
rtl/oc_ram_1r1w_tiled.sv
rtl/oc_mcs_store.sv
rtl/oc_mcs_decide.sv
rtl/oc_mcs_bursts.sv
rtl/oc_mcs.sv
dv/checkers/oc_if_checker.sv
dv/checkers/oc_mcs_checker.sv
dv/unit/oc_mcs/tb_oc_mcs.sv
