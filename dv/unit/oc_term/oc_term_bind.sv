// =============================================================================
// oc_term_bind.sv : checker bind for the terminal store
// =============================================================================

bind oc_term oc_term_checker #(
    .Terminals(Terminals)
) u_term_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ingest_tdata(s_ingest_tdata),
    .ingest_tvalid(s_ingest_tvalid),
    .ingest_tready(s_ingest_tready),
    .cmd_req_valid(termcmd.req_valid),
    .cmd_req_ready(termcmd.req_ready),
    .cmd_req_data({
      termcmd.req_logon,
      termcmd.req_tid,
      termcmd.req_group,
      termcmd.req_class_min,
      termcmd.req_cra_kbps,
      termcmd.req_rbdc_max_kbps
    }),
    .cmd_rsp_valid(termcmd.rsp_valid),
    .init_done(termcmd.init_done),
    .esn0_valid(esn0.valid),
    .esn0_ready(esn0.ready),
    .esn0_init(esn0.init),
    .esn0_tid(esn0.tid),
    .esn0_report_class(esn0.report_class),
    .esn0_value(esn0.value),
    .scan_req_valid(scan.req_valid),
    .scan_req_ready(scan.req_ready),
    .scan_req(scan.req),
    .snap_valid(scan.snap_valid),
    .snap_ready(scan.snap_ready),
    .snap(scan.snap),
    .plan_hold(plan.hold),
    .term_drained(plan.term_drained),
    .state_we(state_we),
    .state_waddr(state_waddr),
    .state_wdata(state_wdata),
    .op_write(write_valid),
    .op_half(write_addr[0]),
    .param_read(param_read),
    .param_write(write_profile || write_request),
    .esn0_push(write_esn0_push),
    .esn0_push_ready(u_esn0_queue.in_ready),
    .snap_push(write_snap_push),
    .snap_push_ready(u_snap_queue.in_ready),
    .clip_valid(events.vbdc_clipped),
    .clip_bytes(events.vbdc_clipped_bytes)
);
