+incdir+dv/demod/tb
rtl/oc_ram_pkg.sv
rtl/oc_ram_1r1w_tiled.sv
rtl/oc_ram_1r1w.sv
rtl/demod/oc_demod_pkg.sv
rtl/demod/oc_demod_tables_pkg.sv
rtl/demod/oc_demod_nco_pkg.sv
rtl/demod/oc_demod_track_pkg.sv
rtl/demod/oc_demod_cfg_if.sv
rtl/demod/oc_demod_estimate_if.sv
rtl/demod/oc_demod_window_if.sv
rtl/demod/oc_demod_ring_read_if.sv
rtl/demod/oc_demod_stream_if.sv
rtl/demod/oc_demod_modcod_if.sv
rtl/demod/oc_demod_cordic.sv
rtl/demod/oc_demod_log2db.sv
rtl/demod/oc_demod_track_select.sv
rtl/demod/oc_demod_track_symbol.sv
rtl/demod/oc_demod_track_loop.sv
rtl/demod/oc_demod_track.sv
rtl/demod/oc_demod_demap.sv
dv/demod/checkers/oc_demod_track_checker.sv
dv/demod/checkers/oc_demod_binds_d.sv
dv/demod/unit/oc_demod_track/oc_demod_track_tb.sv
