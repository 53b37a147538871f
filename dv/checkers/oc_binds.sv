// =============================================================================
// oc_binds.sv : checker binds for the scheduler
// =============================================================================

// -----------------------------------------------------------------------------
// Common blocks
// -----------------------------------------------------------------------------
bind oc_fifo oc_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind oc_ram_1rw oc_ram_checker #(
    .Depth(Depth)
) u_ram_checker (
    .clk       (clk),
    .read_en   (en & ~we),
    .read_addr (addr),
    .write_en  (en & we),
    .write_addr(addr)
);

bind oc_ram_1r1w oc_ram_checker #(
    .Depth(Depth)
) u_ram_checker (
    .clk       (clk),
    .read_en   (re),
    .read_addr (raddr),
    .write_en  (we),
    .write_addr(waddr)
);

// -----------------------------------------------------------------------------
// Top-level streams
// -----------------------------------------------------------------------------
bind oc_top oc_if_checker #(
    .Width(oc_pkg::IngestW)
) u_ingest_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_ingest_tvalid),
    .ready(s_ingest_tready),
    .data (s_ingest_tdata)
);

bind oc_top oc_if_checker #(
    .Width(oc_pkg::PlanW + 1)
) u_plan_stream_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_plan_tvalid),
    .ready(m_plan_tready),
    .data ({m_plan_tlast, m_plan_tdata})
);

bind oc_top oc_if_checker #(
    .Width(oc_pkg::ListW + oc_pkg::CarrierW + 1)
) u_list_stream_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_list_tvalid),
    .ready(m_list_tready),
    .data ({m_list_tlast, m_list_tdest, m_list_tdata})
);

// -----------------------------------------------------------------------------
// Register port
// -----------------------------------------------------------------------------
bind oc_top oc_if_checker #(
    .Width(oc_pkg::AxiAddrW)
) u_axil_aw_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axil_awvalid),
    .ready(s_axil_awready),
    .data (s_axil_awaddr)
);

bind oc_top oc_if_checker #(
    .Width(oc_pkg::AxiDataW + 4)
) u_axil_w_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axil_wvalid),
    .ready(s_axil_wready),
    .data ({s_axil_wstrb, s_axil_wdata})
);

bind oc_top oc_if_checker #(
    .Width(2)
) u_axil_b_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axil_bvalid),
    .ready(s_axil_bready),
    .data (s_axil_bresp)
);

bind oc_top oc_if_checker #(
    .Width(oc_pkg::AxiAddrW)
) u_axil_ar_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axil_arvalid),
    .ready(s_axil_arready),
    .data (s_axil_araddr)
);

bind oc_top oc_if_checker #(
    .Width(oc_pkg::AxiDataW + 2)
) u_axil_r_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axil_rvalid),
    .ready(s_axil_rready),
    .data ({s_axil_rresp, s_axil_rdata})
);

// -----------------------------------------------------------------------------
// Unit channels
// -----------------------------------------------------------------------------
bind oc_top oc_if_checker #(
    .Width($bits(oc_pkg::scan_req_t))
) u_scan_req_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(scan.req_valid),
    .ready(scan.req_ready),
    .data (scan.req)
);

bind oc_top oc_if_checker #(
    .Width($bits(oc_pkg::snapshot_t))
) u_scan_snap_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(scan.snap_valid),
    .ready(scan.snap_ready),
    .data (scan.snap)
);

bind oc_top oc_if_checker #(
    .Width($bits(oc_pkg::demand_t))
) u_scan_dem_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(scan.dem_valid),
    .ready(scan.dem_ready),
    .data (scan.dem)
);

bind oc_top oc_if_checker #(
    .Width($bits(oc_pkg::burst_req_t))
) u_burst_req_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(burst.req_valid),
    .ready(burst.req_ready),
    .data (burst.req)
);

bind oc_top oc_if_checker #(
    .Width(1 + oc_pkg::TidW + oc_pkg::ClassW + oc_pkg::Esn0W)
) u_esn0_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(esn0.valid),
    .ready(esn0.ready),
    .data ({esn0.init, esn0.tid, esn0.report_class, esn0.value})
);

bind oc_top oc_if_checker #(
    .Width(1 + oc_pkg::TidW + oc_pkg::GroupW + oc_pkg::ClassW + 2 * oc_pkg::RateW)
) u_termcmd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(termcmd.req_valid),
    .ready(termcmd.req_ready),
    .data({
      termcmd.req_logon,
      termcmd.req_tid,
      termcmd.req_group,
      termcmd.req_class_min,
      termcmd.req_cra_kbps,
      termcmd.req_rbdc_max_kbps
    })
);

bind oc_top oc_ready_checker #(
    .Terminals(Terminals)
) u_ready_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ingest_tready    (s_ingest_tready),
    .init_done        (termcmd.init_done),
    .plan_hold        (plan.hold),
    .cmd_req_valid    (termcmd.req_valid),
    .cmd_req_ready    (termcmd.req_ready),
    .cmd_req_logon    (termcmd.req_logon),
    .cmd_req_tid      (termcmd.req_tid),
    .cmd_req_class_min(termcmd.req_class_min)
);

// -----------------------------------------------------------------------------
// Unit checkers
// -----------------------------------------------------------------------------
// Binds of the placer, sequencer and terminal store are shared with their unit
// testbenches and listed in checkers.f.
bind oc_cmd oc_cmd_checker u_cmd_checker (
    .*,
    .write_fire (u_regs.write_fire),
    .write_error(u_regs.write_error),
    .read_fire  (u_regs.read_fire),
    .read_data  (u_regs.read_data),
    .read_error (u_regs.read_error)
);

bind oc_mcs oc_mcs_checker u_mcs_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .esn0_valid     (esn0.valid),
    .esn0_ready     (esn0.ready),
    .esn0_init      (esn0.init),
    .esn0_tid       (esn0.tid),
    .esn0_class     (esn0.report_class),
    .esn0_value     (esn0.value),
    .snap_valid     (scan.snap_valid),
    .snap_ready     (scan.snap_ready),
    .snap           (scan.snap),
    .dem_valid      (scan.dem_valid),
    .dem_ready      (scan.dem_ready),
    .dem            (scan.dem),
    .carrier_enable (tables.carrier_enable),
    .carrier_class  (tables.carrier_class),
    .modcod_esn0_req(tables.modcod_esn0_req),
    .modcod_payload (tables.modcod_payload),
    .no_usable_class(events.no_usable_class)
);

bind oc_alloc oc_alloc_checker #(
    .Terminals(Terminals),
    .Probes   (1'b1)
) u_alloc_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .compute        (plan.compute),
    .scan_done      (plan.scan_done),
    .cra_done       (plan.cra_done),
    .abort          (plan.abort),
    .done           (plan.done),
    .done_cra_only  (plan.done_cra_only),
    .decision_parity(plan.decision_parity),
    .decision_emitted(plan.decision_emitted),
    .scan_req_valid (scan.req_valid),
    .scan_req_ready (scan.req_ready),
    .scan_req       (scan.req),
    .dem_valid      (scan.dem_valid),
    .dem_ready      (scan.dem_ready),
    .dem            (scan.dem),
    .burst_req_valid(burst.req_valid),
    .burst_req_ready(burst.req_ready),
    .burst_req      (burst.req),
    .rsp_valid      (burst.rsp_valid),
    .rsp            (burst.rsp),
    .unplaced       (events.unplaced),
    .unplaced_bursts(events.unplaced_bursts),
    .pass           (u_pass.pass),
    .visit          (u_pass.visit),
    .visit_placed   (u_pass.visit_placed),
    .visit_unlinked (u_pass.visit_unlink),
    .full           (full),
    .cra_push       (u_cra.visit_push),
    .cra_push_skipped(u_cra.first_skipped),
    .cra_miss       (u_cra.miss),
    .cra_class      (u_cra.held_req.burst_class),
    .cra_blocked    (u_cra.entry.blocked),
    .cra_blocked_next(u_cra.entry_next.blocked),
    .pass_load_try  (u_pass.load_try),
    .pass_load_idle (u_pass.load_idle),
    .pass_met       (u_pass.ahead_outlook.met),
    .pass_candidates(u_pass.ahead_outlook.candidates),
    .pass_first     (u_pass.ahead_outlook.first)
);

bind oc_top oc_full_checker u_full_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .full      (u_alloc.full),
    .free_slots(u_place.u_occ.free)
);

// The plan buffer writes are taken one cycle late, where write_bank is valid
bind oc_out oc_out_checker u_out_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_plan_tdata    (m_plan_tdata),
    .m_plan_tvalid   (m_plan_tvalid),
    .m_plan_tready   (m_plan_tready),
    .m_plan_tlast    (m_plan_tlast),
    .m_list_tdata    (m_list_tdata),
    .m_list_tdest    (m_list_tdest),
    .m_list_tvalid   (m_list_tvalid),
    .m_list_tready   (m_list_tready),
    .m_list_tlast    (m_list_tlast),
    .begin_plan      (begin_q),
    .write_bank      (write_bank),
    .wr_valid        (write_q),
    .wr_slot         (write_slot_q),
    .start           (plan.start),
    .bank            (plan.bank),
    .ready           (plan.ready),
    .ready_bank      (plan.ready_bank),
    .bank_free       (plan.bank_free),
    .plan_dropped    (events.plan_dropped),
    .vbdc_granted    (events.vbdc_granted),
    .vbdc_dropped    (events.vbdc_dropped),
    .plan_emitted    (events.plan_emitted),
    .decision_parity (plan.decision_parity),
    .decision_emitted(plan.decision_emitted)
);

bind oc_out_walk oc_out_walk_checker #(
    .WordW(WordW)
) u_walk_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .slot_valid (slot_valid),
    .slot       (slot),
    .slot_bank  (slot_bank),
    .slot_taken (slot_taken),
    .ahead_valid(ahead_valid),
    .ahead_word (ahead_word)
);

bind oc_top oc_cover u_cover (.*);

// -----------------------------------------------------------------------------
// Proved properties
// -----------------------------------------------------------------------------
bind oc_top oc_formal_props u_formal_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .swap_req      (commit.swap_req),
    .swap_done     (commit.swap_done),
    .bank_swap     (u_cmd.bank_swap),
    .commit_pending(u_cmd.commit_pending),
    .shadow_write  (u_cmd.carrier_we | u_cmd.modcod_we | u_cmd.group_we),
    .active_bank({
      tables.carrier_enable,
      tables.carrier_class,
      tables.modcod_esn0_req,
      tables.modcod_payload,
      tables.modcod_recip,
      tables.group_guarantee,
      tables.group_cap,
      tables.group_weight
    }),
    .shadow_bank({
      u_cmd.u_tables.shadow_carrier_enable,
      u_cmd.u_tables.shadow_carrier_class,
      u_cmd.u_tables.shadow_modcod_esn0_req,
      u_cmd.u_tables.shadow_modcod_payload,
      u_cmd.u_tables.shadow_modcod_recip,
      u_cmd.u_tables.shadow_group_guarantee,
      u_cmd.u_tables.shadow_group_cap,
      u_cmd.u_tables.shadow_group_weight
    }),
    .epoch         (tables.epoch),
    .init_done     (termcmd.init_done),
    .term_req_valid(termcmd.req_valid),
    .term_req_ready(termcmd.req_ready),
    .term_rsp_valid(termcmd.rsp_valid),
    .req_valid     (burst.req_valid),
    .req_ready     (burst.req_ready),
    .req           (burst.req),
    .rsp_valid     (burst.rsp_valid),
    .rsp           (burst.rsp)
);
