# =============================================================================
# oc_demod_top.f : burst demodulator sources
# =============================================================================

# Packages
rtl/oc_ram_pkg.sv
rtl/demod/oc_demod_pkg.sv
rtl/demod/oc_demod_tables_pkg.sv
rtl/demod/oc_demod_uw_pkg.sv
rtl/demod/oc_demod_nco_pkg.sv
rtl/demod/oc_demod_track_pkg.sv

# Interfaces
rtl/demod/oc_demod_cfg_if.sv
rtl/demod/oc_demod_modcod_if.sv
rtl/demod/oc_demod_lookup_if.sv
rtl/demod/oc_demod_side_if.sv
rtl/demod/oc_demod_region_if.sv
rtl/demod/oc_demod_window_if.sv
rtl/demod/oc_demod_estimate_if.sv
rtl/demod/oc_demod_ring_read_if.sv
rtl/demod/oc_demod_stream_if.sv
rtl/demod/oc_demod_event_if.sv
rtl/demod/oc_demod_ref_if.sv

# Shared blocks
rtl/oc_fifo.sv
rtl/oc_ram_1r1w.sv
rtl/oc_ram_1r1w_tiled.sv
rtl/oc_ram_1r1w_mask.sv
rtl/oc_axil_write.sv
rtl/oc_axil_read.sv

# Math
rtl/demod/oc_demod_cordic.sv
rtl/demod/oc_demod_log2db.sv

# Units
rtl/demod/oc_demod_regs.sv
rtl/demod/oc_demod_plan_list.sv
rtl/demod/oc_demod_plan_close.sv
rtl/demod/oc_demod_plan.sv
rtl/demod/oc_demod_region_queue.sv
rtl/demod/oc_demod_window_pool.sv
rtl/demod/oc_demod_window_list.sv
rtl/demod/oc_demod_ingest.sv
rtl/demod/oc_demod_ring.sv
rtl/demod/oc_demod_uw_corr.sv
rtl/demod/oc_demod_uw_scan.sv
rtl/demod/oc_demod_uw_div.sv
rtl/demod/oc_demod_uw_back.sv
rtl/demod/oc_demod_uw.sv
rtl/demod/oc_demod_track_select.sv
rtl/demod/oc_demod_track_symbol.sv
rtl/demod/oc_demod_track_loop.sv
rtl/demod/oc_demod_track.sv
rtl/demod/oc_demod_demap.sv
rtl/demod/oc_demod_out.sv
rtl/demod/oc_demod_top.sv
