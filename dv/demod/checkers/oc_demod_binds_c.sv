// =============================================================================
// oc_demod_binds_c.sv : checker binds for the UW engine
// =============================================================================

bind oc_demod_uw oc_demod_uw_checker u_uw_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .region_valid  (region.valid),
    .region_ready  (region.ready),
    .region_carrier(region.carrier),
    .region_base   (region.base),
    .region_window (region.window),
    .region_skip   (region.skip),
    .region_burst  (region.burst),
    .done          (region.done),
    .done_carrier  (region.done_carrier),
    .done_detected (region.done_detected),
    .ring_valid    (ring.valid),
    .ring_ready    (ring.ready),
    .ring_carrier  (ring.carrier),
    .ring_addr     (ring.addr),
    .ring_rsp_valid(ring.rsp_valid),
    .tag_valid     (tag_valid),
    .entry_ready   (entry_ready),
    .write         (write),
    .write_carrier (write_carrier),
    .take          (estimate.take),
    .take_carrier  (estimate.take_carrier),
    .load          (load),
    .emitting      (u_scan.emitting),
    .result_valid  (result_valid),
    .side_push     (start),
    .side_ready    (side_ready),
    .side_pop      (back_valid),
    .side_valid    (side_valid),
    .early_push    (u_back.early_push),
    .early_ready   (u_back.early_ready),
    .early_valid   (u_back.early_valid)
);
