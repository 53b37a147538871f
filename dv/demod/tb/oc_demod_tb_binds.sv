// =============================================================================
// oc_demod_tb_binds.sv : testbench monitors bound into the demodulator
// =============================================================================

bind oc_demod_top oc_demod_ring_monitor u_ring_monitor (
    .clk           (clk),
    .rst_n         (rst_n),
    .stored        (u_ingest.stored),
    .tail          (window.tail),
    .holding       (window.holding),
    .oldest        (u_ingest.oldest),
    .start         (u_ingest.beat_valid && u_ingest.start),
    .start_carrier (u_ingest.beat_carrier),
    .answer_valid  (u_ingest.answer_valid),
    .answer_keep   (u_ingest.answer_keep),
    .answer_carrier(u_ingest.answer_carrier),
    .end_valid     (window.end_valid),
    .end_carrier   (window.end_carrier),
    .end_count     (window.end_count),
    .end_status    (window.end_status),
    .region_valid  (region.valid),
    .region_ready  (region.ready),
    .region_carrier(region.carrier),
    .region_base   (region.base),
    .region_skip   (region.skip),
    .done          (region.done),
    .done_carrier  (region.done_carrier)
);
