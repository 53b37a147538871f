// =============================================================================
// oc_demod_binds_b.sv : checker binds of the intake, rings and output
// =============================================================================

// -----------------------------------------------------------------------------
// Sample rings
// -----------------------------------------------------------------------------
bind oc_demod_ring oc_demod_ring_checker u_ring_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .write          (write),
    .write_carrier  (write_carrier),
    .write_addr     (write_addr),
    .write_data     (write_data),
    .uw_valid       (uw_read.valid),
    .uw_ready       (uw_read.ready),
    .uw_carrier     (uw_read.carrier),
    .uw_addr        (uw_read.addr),
    .uw_rsp_valid   (uw_read.rsp_valid),
    .uw_data        (uw_read.data),
    .uw_data_next   (uw_read.data_next),
    .track_valid    (track_read.valid),
    .track_ready    (track_read.ready),
    .track_carrier  (track_read.carrier),
    .track_addr     (track_read.addr),
    .track_rsp_valid(track_read.rsp_valid),
    .track_data     (track_read.data)
);

// -----------------------------------------------------------------------------
// Intake
// -----------------------------------------------------------------------------
bind oc_demod_ingest oc_demod_ingest_checker u_ingest_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_sample_tready   (s_sample_tready),
    .active            (active),
    .hit               (hit),
    .storing           (storing),
    .ended             (ended),
    .region_sent       (region_sent),
    .end_sent          (end_sent),
    .busy              (busy),
    .held              (held),
    .turn              (turn),
    .stored            (stored),
    .region_entry      (entry),
    .tail              (window.tail),
    .shown             (window.stored),
    .beat_carrier_valid(beat_valid),
    .beat_carrier      (beat_carrier),
    .start             (start),
    .hold              (hold),
    .promote           (promote),
    .promote_carrier   (promote_carrier),
    .store             (store),
    .answer_keep       (answer_keep),
    .answer_carrier    (answer_carrier),
    .lookup_head       (lookup_head),
    .lookup_issue      (lookup_issue),
    .lookup_tail       (lookup_tail),
    .request_take      (request_take),
    .request_carrier   (lookup.req_carrier),
    .rsp_valid         (lookup.rsp_valid),
    .push              (push),
    .push_carrier      (push_carrier),
    .entry_cut         (cut_region),
    .push_class        (push_class),
    .pop               (pop),
    .pop_carrier       (pop_carrier),
    .region_valid      (region.valid),
    .region_ready      (region.ready),
    .region_carrier    (region.carrier),
    .region_skip       (region.skip),
    .region_status     (region.burst.status),
    .pop_class         (pop_class),
    .done              (region.done),
    .done_carrier      (region.done_carrier),
    .end_valid         (window.end_valid),
    .end_carrier       (window.end_carrier),
    .end_count         (window.end_count)
);

bind oc_demod_ingest oc_if_checker #(
    .Width(oc_demod_pkg::SfTagW + oc_demod_pkg::CarrierW + oc_demod_pkg::SlotW)
) u_lookup_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lookup.req_valid),
    .ready(lookup.req_ready),
    .data ({lookup.req_sf, lookup.req_carrier, lookup.req_slot})
);

bind oc_demod_ingest oc_if_checker #(
    .Width(oc_demod_pkg::CarrierW + oc_demod_pkg::CountW + oc_demod_pkg::WindowW + 1 + $bits(
        oc_demod_pkg::burst_t
    ))
) u_region_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(region.valid),
    .ready(region.ready),
    .data ({region.carrier, region.base, region.window, region.skip, region.burst})
);

// -----------------------------------------------------------------------------
// Output
// -----------------------------------------------------------------------------
bind oc_demod_out oc_demod_out_checker u_out_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .occupancy      (occupancy),
    .reserved       (reserved),
    .stored         (stored),
    .stage_count    (stage_count),
    .read_back      (read_back),
    .stage_in_ready (stage_in_ready),
    .stream_valid   (stream.valid),
    .stream_kind    (stream.kind),
    .stream_carrier (stream.carrier),
    .skid_in_ready  (skid_in_ready),
    .skid_empty     (skid_count == '0),
    .side_valid     (side.valid),
    .side_ready     (side.ready),
    .side_carrier   (side.carrier),
    .open_group     (open_group),
    .side_grant     (side_grant),
    .side_idle      (side_state == SideIdle),
    .write          (write),
    .write_data     (write_entry[63:0]),
    .write_dest     (write_entry[69:64]),
    .write_last     (write_entry[70]),
    .m_burst_tdata  (m_burst_tdata),
    .m_burst_tdest  (m_burst_tdest),
    .m_burst_tlast  (m_burst_tlast),
    .m_burst_tvalid (m_burst_tvalid),
    .m_burst_tready (m_burst_tready),
    .report_push    (report_push),
    .m_report_tvalid(m_report_tvalid)
);

bind oc_demod_out oc_if_checker #(
    .Width(64 + oc_demod_pkg::CarrierW + 1)
) u_burst_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_burst_tvalid),
    .ready(m_burst_tready),
    .data ({m_burst_tlast, m_burst_tdest, m_burst_tdata})
);

bind oc_demod_out oc_if_checker #(
    .Width(64)
) u_report_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_report_tvalid),
    .ready(m_report_tready),
    .data (m_report_tdata)
);
