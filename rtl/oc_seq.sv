// =============================================================================
// oc_seq.sv : superframe sequencer
// =============================================================================

module oc_seq
  import oc_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         hub_tick,
    input logic                         hub_sf_sync,
    input logic               [SfW-1:0] hub_sf_number,
          oc_plan_ctrl_if.seq           plan,
          oc_commit_if.seq              commit,
          oc_tables_if.user             tables,
          oc_event_if.seq               events
);

  typedef enum logic [1:0] {
    SeqIdle  = 2'd0,
    SeqDrain = 2'd1,
    SeqRun   = 2'd2
  } seq_state_e;

  localparam int unsigned CycleW = CountW;

  // ---------------------------------------------------------------------------
  // Hub time
  // ---------------------------------------------------------------------------
  logic time_valid;
  sf_t  current_sf;
  logic time_changed;
  logic time_reloaded;
  logic time_first;
  logic time_fault;

  oc_seq_time u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .hub_tick     (hub_tick),
      .hub_sf_sync  (hub_sf_sync),
      .hub_sf_number(hub_sf_number),
      .time_valid   (time_valid),
      .current_sf   (current_sf),
      .time_changed (time_changed),
      .time_reloaded(time_reloaded),
      .time_first   (time_first),
      .time_fault   (time_fault)
  );

  // ---------------------------------------------------------------------------
  // Lead windows
  // ---------------------------------------------------------------------------
  // The sums trail current_sf by one cycle, so no decision is taken in the
  // cycle after the count moves (time_changed).
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] late_lead;
  sf_t              lead_limit;
  sf_t              late_limit;

  assign lead      = tables.cfg.lead;
  assign late_lead = (tables.cfg.min_lead < lead) ? tables.cfg.min_lead : lead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_limit <= '0;
      late_limit <= '0;
    end else begin
      lead_limit <= current_sf + SfW'(lead);
      late_limit <= current_sf + SfW'(late_lead);
    end
  end

  // ---------------------------------------------------------------------------
  // Start decision
  // ---------------------------------------------------------------------------
  seq_state_e state;
  sf_t        next_target;
  sf_t        target;
  logic       bank;
  logic       last_bank;
  logic       start_bank;
  logic       any_bank_free;
  logic       in_window;
  logic       target_late;
  logic       may_start;
  logic       start_now;
  logic       skip_now;

  assign any_bank_free = |plan.bank_free;
  assign start_bank = plan.bank_free[!last_bank] ? !last_bank : last_bank;
  assign in_window = sf_at_or_after(lead_limit, next_target);
  assign target_late = !sf_at_or_after(next_target, late_limit);

  assign may_start = (state == SeqIdle) && time_valid && !time_changed && any_bank_free &&
      in_window;
  assign start_now = may_start && !target_late;
  assign skip_now = may_start && target_late;

  // ---------------------------------------------------------------------------
  // Realignment of next_target
  // ---------------------------------------------------------------------------
  sf_t            target_ahead;
  logic [LeadW:0] double_lead;
  logic           keep_target;

  assign target_ahead = next_target - current_sf;
  assign double_lead  = {lead, 1'b0};
  assign keep_target  = (target_ahead != '0) && (target_ahead <= SfW'(double_lead));

  // ---------------------------------------------------------------------------
  // Plan control
  // ---------------------------------------------------------------------------
  logic                 start_q;
  logic                 hold_q;
  logic                 compute_q;
  logic                 swap_seen;
  logic                 compute_now;
  logic [   CycleW-1:0] cycles;
  logic [DeadlineW-1:0] deadline;
  logic                 deadline_hit;
  logic                 abort_q;
  logic                 abort_sent;
  logic                 plan_late;

  assign compute_now = (state == SeqDrain) && (swap_seen || commit.swap_done) &&
      plan.term_drained && !time_changed;
  assign plan_late = !sf_at_or_after(target, late_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= SeqIdle;
      next_target  <= '0;
      target       <= '0;
      bank         <= 1'b0;
      last_bank    <= 1'b1;
      start_q      <= 1'b0;
      hold_q       <= 1'b0;
      compute_q    <= 1'b0;
      swap_seen    <= 1'b0;
      cycles       <= '0;
      deadline     <= '0;
      deadline_hit <= 1'b0;
      abort_q      <= 1'b0;
      abort_sent   <= 1'b0;
    end else begin
      start_q   <= 1'b0;
      compute_q <= 1'b0;
      abort_q   <= 1'b0;

      // First sync or realignment
      if (time_reloaded) begin
        if (time_first || !keep_target) begin
          next_target <= current_sf + SfW'(lead);
        end
      end

      // Idle
      if (start_now) begin
        state        <= SeqDrain;
        target       <= next_target;
        bank         <= start_bank;
        last_bank    <= start_bank;
        start_q      <= 1'b1;
        hold_q       <= 1'b1;
        swap_seen    <= 1'b0;
        cycles       <= '0;
        deadline     <= tables.cfg.deadline;
        deadline_hit <= 1'b0;
        abort_sent   <= 1'b0;
      end
      if (skip_now) begin
        next_target <= next_target + 1'b1;
      end

      // Plan running
      if (state != SeqIdle) begin
        cycles <= cycles + 1'b1;
        if ((cycles == CycleW'(deadline)) || plan_late) begin
          deadline_hit <= 1'b1;
        end
      end

      // Drain and swap
      if ((state == SeqDrain) && commit.swap_done) begin
        swap_seen <= 1'b1;
      end
      if (compute_now) begin
        state     <= SeqRun;
        compute_q <= 1'b1;
        if (next_target == target) begin
          next_target <= target + 1'b1;
        end
      end

      // Scan end
      if (hold_q && plan.scan_done) begin
        hold_q <= 1'b0;
      end

      // Abort once per plan
      if ((state == SeqRun) && deadline_hit && !abort_sent && !plan.done) begin
        abort_q    <= 1'b1;
        abort_sent <= 1'b1;
      end

      // Done
      if ((state == SeqRun) && plan.done) begin
        state <= SeqIdle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion and events
  // ---------------------------------------------------------------------------
  logic              ready_q;
  logic              ready_bank_q;
  logic              ready_cra_only_q;
  logic              plan_done_q;
  logic              plan_cra_only_q;
  logic              plan_skipped_q;
  logic [CountW-1:0] plan_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q          <= 1'b0;
      ready_bank_q     <= 1'b0;
      ready_cra_only_q <= 1'b0;
      plan_done_q      <= 1'b0;
      plan_cra_only_q  <= 1'b0;
      plan_skipped_q   <= 1'b0;
      plan_cycles_q    <= '0;
    end else begin
      ready_q         <= 1'b0;
      plan_done_q     <= 1'b0;
      plan_cra_only_q <= 1'b0;
      plan_skipped_q  <= skip_now;
      if ((state == SeqRun) && plan.done) begin
        ready_q          <= 1'b1;
        ready_bank_q     <= bank;
        ready_cra_only_q <= plan.done_cra_only;
        plan_done_q      <= 1'b1;
        plan_cra_only_q  <= plan.done_cra_only;
        plan_cycles_q    <= cycles;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign plan.start           = start_q;
  assign plan.target          = target;
  assign plan.bank            = bank;
  assign plan.hold            = hold_q;
  assign plan.compute         = compute_q;
  assign plan.abort           = abort_q;
  assign plan.current_sf      = current_sf;
  assign plan.ready           = ready_q;
  assign plan.ready_bank      = ready_bank_q;
  assign plan.ready_cra_only  = ready_cra_only_q;

  assign commit.time_valid    = time_valid;
  assign commit.next_target   = next_target;
  assign commit.swap_req      = start_q;
  assign commit.swap_target   = target;

  assign events.plan_done     = plan_done_q;
  assign events.plan_cra_only = plan_cra_only_q;
  assign events.plan_skipped  = plan_skipped_q;
  assign events.time_fault    = time_fault;
  assign events.plan_cycles   = plan_cycles_q;

endmodule
