// =============================================================================
// oc_demod_binds_d.sv : symbol pipeline checker bind
// =============================================================================

bind oc_demod_track oc_demod_track_checker u_track_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .beat_read          (u_symbol.u_beat_state.re),
    .beat_read_carrier  (u_symbol.u_beat_state.raddr),
    .beat_write         (u_symbol.u_beat_state.we),
    .beat_write_carrier (u_symbol.u_beat_state.waddr),
    .pilot_read         (u_symbol.u_pilot_state.re),
    .pilot_read_carrier (u_symbol.u_pilot_state.raddr),
    .pilot_write        (u_symbol.u_pilot_state.we),
    .pilot_write_carrier(u_symbol.u_pilot_state.waddr),
    .nco_step           (nco_step),
    .nco_load           (nco_load),
    .nco_carrier        (nco_carrier),
    .loop_update        (release_valid),
    .loop_carrier       (release_carrier),
    .ring_valid         (ring.valid),
    .ring_ready         (ring.ready),
    .ring_carrier       (ring.carrier),
    .request_tail       (u_select.request_tail),
    .stored             (window.stored),
    .end_fill           (u_select.end_fill_q),
    .end_count          (u_select.end_count_q),
    .held               (u_select.held_q),
    .holding            (window.holding),
    .end_take           (u_select.end_pop),
    .ready              (estimate.ready),
    .take               (estimate.take),
    .take_carrier       (estimate.take_carrier),
    .item_valid         (stream.valid),
    .item_kind          (stream.kind),
    .item_carrier       (stream.carrier)
);
