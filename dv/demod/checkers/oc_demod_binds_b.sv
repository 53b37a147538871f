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
    .clk            (clk),
    .rst_n          (rst_n),
    .s_sample_tready(s_sample_tready),
    .storing        (storing),
    .holds          (holds),
    .stored         (stored),
    .window_entry   (window_entry),
    .busy           (u_list.busy),
    .region_base    (u_list.region_base),
    .tail           (window.tail),
    .holding        (window.holding),
    .oldest         (oldest),
    .shown          (window.stored),
    .beat_valid     (beat_valid),
    .beat_carrier   (beat_carrier),
    .beat_sf        (beat_sf),
    .beat_slot      (beat_symbol[oc_demod_pkg::SymbolW-1:oc_demod_pkg::OffsetW]),
    .opening        (opening),
    .start          (start),
    .store          (store),
    .give_back      (give_back),
    .free_valid     (free_valid),
    .free_entry     (free_entry),
    .free           (u_list.u_pool.free),
    .lookup_head    (lookup_head),
    .lookup_issue   (lookup_issue),
    .lookup_tail    (lookup_tail),
    .request_take   (request_take),
    .request_carrier(lookup.req_carrier),
    .rsp_valid      (lookup.rsp_valid),
    .answer_valid   (answer_valid),
    .answer_keep    (answer_keep),
    .answer_carrier (answer_carrier),
    .answer_entry   (answer_entry),
    .listed         (u_list.listed),
    .first          (u_list.first),
    .loaded         (u_list.loaded),
    .region_sent    (u_list.region_sent),
    .now_ended      (u_list.now_ended),
    .now_end        (u_list.now_end),
    .close          (u_list.close_first),
    .serve          (u_list.serve),
    .serve_carrier  (u_list.serve_carrier),
    .push           (u_list.push),
    .push_carrier   (u_list.push_carrier),
    .push_class     (u_list.push_class),
    .pop            (u_list.pop),
    .pop_carrier    (pop_carrier),
    .pop_class      (u_list.pop_class),
    .region_valid   (region.valid),
    .region_ready   (region.ready),
    .region_carrier (region.carrier),
    .region_skip    (region.skip),
    .region_status  (region.burst.status),
    .waiting        (region.waiting),
    .done           (region.done),
    .done_carrier   (region.done_carrier),
    .end_valid      (window.end_valid),
    .end_carrier    (window.end_carrier),
    .end_count      (window.end_count)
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
