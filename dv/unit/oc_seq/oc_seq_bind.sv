// =============================================================================
// oc_seq_bind.sv : sequencer checker bind for the unit testbench
// =============================================================================

bind oc_seq oc_seq_checker u_seq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (plan.start),
    .target        (plan.target),
    .bank          (plan.bank),
    .hold          (plan.hold),
    .term_drained  (plan.term_drained),
    .compute       (plan.compute),
    .scan_done     (plan.scan_done),
    .abort         (plan.abort),
    .done          (plan.done),
    .done_cra_only (plan.done_cra_only),
    .ready         (plan.ready),
    .ready_bank    (plan.ready_bank),
    .ready_cra_only(plan.ready_cra_only),
    .bank_free     (plan.bank_free),
    .time_valid    (commit.time_valid),
    .next_target   (commit.next_target),
    .swap_req      (commit.swap_req),
    .swap_target   (commit.swap_target),
    .swap_done     (commit.swap_done),
    .plan_done     (events.plan_done),
    .plan_skipped  (events.plan_skipped)
);
