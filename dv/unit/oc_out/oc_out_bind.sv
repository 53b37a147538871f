// =============================================================================
// oc_out_bind.sv : plan writer checker bind for the unit testbench
// =============================================================================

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
    .begin_plan      (planwr.begin_plan),
    .write_bank      (planwr.bank),
    .wr_valid        (planwr.wr_valid),
    .wr_slot         (planwr.wr_slot),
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
