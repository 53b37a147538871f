// =============================================================================
// oc_demod_uw_back_miter.sv : UW back end against its mutant copy
// =============================================================================

module oc_demod_uw_back_miter
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
(
    input logic    clk,
    input logic    in_valid,
    input search_t in
);

  localparam int unsigned SinceW = 4;
  localparam int unsigned CordicStages = 14;
  localparam int unsigned EarlyDepth = 4;
  localparam int unsigned EarlyPtrW = 2;
  localparam int unsigned EarlyCountW = 3;
  localparam logic signed [Db16W-1:0] MetricFloor = -Db16W'(2048);

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Both back ends on the same inputs
  // ---------------------------------------------------------------------------
  logic      gold_valid;
  estimate_t gold_estimate;
  logic      mutant_valid;
  estimate_t mutant_estimate;

  oc_demod_uw_back gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in          (in),
      .out_valid   (gold_valid),
      .out_estimate(gold_estimate)
  );

  oc_demod_uw_back_mutant mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in          (in),
      .out_valid   (mutant_valid),
      .out_estimate(mutant_estimate)
  );

  // ---------------------------------------------------------------------------
  // Search result spacing
  // ---------------------------------------------------------------------------
  // Counted as the UW checker counts it, saturating at ResultHold
  logic [SinceW-1:0] since_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_result <= SinceW'(ResultHold);
    end else if (in_valid) begin
      since_result <= SinceW'(1);
    end else if (since_result < SinceW'(ResultHold)) begin
      since_result <= since_result + 1'b1;
    end
  end

`ifndef OC_MITER_UNSPACED
  always_comb begin
    if (rst_n && in_valid) begin
      m_result_spacing : assume (since_result >= SinceW'(ResultHold));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_same_valid : assert (gold_valid == mutant_valid);
`ifndef OC_MITER_METRIC
      if (gold_valid) begin
        a_same_estimate : assert (gold_estimate == mutant_estimate);
      end
`endif
      if (gold.hold_take) begin
        a_same_metric_read : assert (gold.metric == mutant.metric);
      end
    end
  end

`ifdef OC_MITER_COVER
  always_comb begin
    if (rst_n) begin
      c_metric_read : cover (gold.hold_take && gold.metric != MetricFloor);
      c_estimate : cover (gold_valid);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // The reset control state is the same in both copies
  always_comb begin
    if (rst_n) begin
      l_valids :
      assert ({gold.hold_delay, gold.step, gold.early_push, gold.length_valid,
                          gold.mantissa_valid, gold.table_valid, gold.product_valid,
                          gold.gain_valid} == {mutant.hold_delay, mutant.step,
                          mutant.early_push, mutant.length_valid, mutant.mantissa_valid,
                          mutant.table_valid, mutant.product_valid, mutant.gain_valid});
      l_log_valids :
      assert ({gold.u_log.lead_valid, gold.u_log.part_valid,
                              gold.u_log.out_valid} == {mutant.u_log.lead_valid,
                              mutant.u_log.part_valid, mutant.u_log.out_valid});
      l_cordic_span :
      assert ({gold.u_cordic.g_normalize.span_valid,
                               gold.u_cordic.g_normalize.shift_valid} ==
                              {mutant.u_cordic.g_normalize.span_valid,
                               mutant.u_cordic.g_normalize.shift_valid});
      if (gold.u_cordic.g_normalize.span_valid) begin
        l_span_tag :
        assert (gold.u_cordic.g_normalize.span_tag == mutant.u_cordic.g_normalize.span_tag);
      end
      if (gold.u_cordic.g_normalize.shift_valid) begin
        l_shift_tag :
        assert (gold.u_cordic.g_normalize.shift_tag == mutant.u_cordic.g_normalize.shift_tag);
      end
      l_div_valids : assert (gold.u_div.valid == mutant.u_div.valid);
      l_early_state :
      assert ({gold.u_early.write_ptr, gold.u_early.read_ptr,
                               gold.u_early.count} == {mutant.u_early.write_ptr,
                               mutant.u_early.read_ptr, mutant.u_early.count});
    end
  end

  for (genvar stage = 0; stage < 4; stage++) begin : g_detect
    always_comb begin
      if (rst_n) begin
        l_detect_valid : assert (gold.detect_valid[stage] == mutant.detect_valid[stage]);
      end
    end
  end

  for (genvar stage = 0; stage <= CordicStages; stage++) begin : g_cordic
    always_comb begin
      if (rst_n) begin
        l_cordic_valid :
        assert (gold.u_cordic.stage_valid[stage] == mutant.u_cordic.stage_valid[stage]);
        if (gold.u_cordic.stage_valid[stage]) begin
          l_cordic_tag :
          assert (gold.u_cordic.stage_tag[stage] == mutant.u_cordic.stage_tag[stage]);
        end
      end
    end
  end

`ifndef OC_MITER_METRIC
  // Every entry held in the early FIFO is the same in both copies
  for (genvar slot = 0; slot < EarlyDepth; slot++) begin : g_early
    logic [EarlyPtrW-1:0] place;

    assign place = gold.u_early.read_ptr + EarlyPtrW'(slot);

    always_comb begin
      if (rst_n && gold.u_early.count > EarlyCountW'(slot)) begin
        l_early_entry : assert (gold.u_early.storage[place] == mutant.u_early.storage[place]);
      end
    end
  end
`endif

endmodule
