+incdir+dv/demod/tb
rtl/oc_fifo.sv
rtl/oc_ram_pkg.sv
rtl/oc_ram_1r1w.sv
rtl/oc_ram_1r1w_tiled.sv
rtl/demod/oc_demod_pkg.sv
rtl/demod/oc_demod_cfg_if.sv
rtl/demod/oc_demod_region_if.sv
rtl/demod/oc_demod_ring_read_if.sv
rtl/demod/oc_demod_estimate_if.sv
rtl/demod/oc_demod_tables_pkg.sv
rtl/demod/oc_demod_uw_pkg.sv
rtl/demod/oc_demod_cordic.sv
rtl/demod/oc_demod_log2db.sv
rtl/demod/oc_demod_uw_corr.sv
rtl/demod/oc_demod_uw_scan.sv
rtl/demod/oc_demod_uw_div.sv
rtl/demod/oc_demod_uw_back.sv
rtl/demod/oc_demod_uw.sv
dv/checkers/oc_fifo_checker.sv
dv/demod/checkers/oc_demod_uw_checker.sv
dv/demod/unit/oc_demod_uw/oc_demod_uw_bind.sv
dv/demod/checkers/oc_demod_binds_c.sv
dv/demod/unit/oc_demod_uw/tb_oc_demod_uw.sv
