// =============================================================================
// oc_demod_uw_scan.sv : candidate metrics and best candidate
// =============================================================================

module oc_demod_uw_scan
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load,
    input  logic       [   WindowW-1:0] load_window,
    input  logic       [ThresholdW-1:0] load_threshold,
    input  candidate_t [Candidates-1:0] sums,
    output logic       [ ScanLeftW-1:0] scan_left,
    output logic                        result_valid,
    output search_t                     result
);

  typedef logic [CorrSquareW-1:0] square_t;
  typedef logic [CorrSquareW:0] segment_power_t;
  typedef logic [CorrSquareW+1:0] half_power_t;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [CandidateW-1:0] position;
    candidate_t            sums;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Snapshot chain
  // ---------------------------------------------------------------------------
  // The accumulators are copied at the region end and shifted out one
  // candidate per cycle, so the next region accumulates meanwhile.
  candidate_t [Candidates-1:0] chain;
  logic       [CandidateW-1:0] emit_position;
  logic       [CandidateW-1:0] emit_last;
  logic                        emitting;
  logic       [   WindowW-1:0] region_window;
  logic       [ThresholdW-1:0] region_threshold;

  always_ff @(posedge clk) begin
    if (load) begin
      chain <= sums;
    end else if (emitting) begin
      chain <= {candidate_t'(0), chain[Candidates-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitting  <= 1'b0;
      scan_left <= '0;
    end else begin
      if (load) begin
        emitting  <= 1'b1;
        scan_left <= ScanLeftW'(4 * load_window + 1 + ScanGap);
      end else begin
        if (emitting && emit_position == emit_last) begin
          emitting <= 1'b0;
        end
        if (scan_left != '0) begin
          scan_left <= scan_left - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      emit_position    <= '0;
      emit_last        <= CandidateW'(4 * load_window);
      region_window    <= load_window;
      region_threshold <= load_threshold;
    end else begin
      emit_position <= emit_position + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Metric pipeline
  // ---------------------------------------------------------------------------
  logic                         square_valid;
  slot_t                        square_slot;
  square_t                      square        [Segments] [2];
  logic                         segment_valid;
  slot_t                        segment_slot;
  segment_power_t               segment_power [Segments];
  logic                         half_valid;
  slot_t                        half_slot;
  half_power_t                  half_power    [       2];
  logic                         metric_valid;
  slot_t                        metric_slot;
  logic           [MetricW-1:0] metric;

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      square[s][0] <= square_t'(chain[0].corr[s].re * chain[0].corr[s].re);
      square[s][1] <= square_t'(chain[0].corr[s].im * chain[0].corr[s].im);
    end
    square_slot <= '{
        first: (emit_position == '0),
        last: (emit_position == emit_last),
        position: emit_position,
        sums: chain[0]
    };
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      segment_power[s] <= segment_power_t'(square[s][0]) + segment_power_t'(square[s][1]);
    end
    segment_slot <= square_slot;
  end

  always_ff @(posedge clk) begin
    half_power[0] <= half_power_t'(segment_power[0]) + half_power_t'(segment_power[1]);
    half_power[1] <= half_power_t'(segment_power[2]) + half_power_t'(segment_power[3]);
    half_slot     <= segment_slot;
  end

  always_ff @(posedge clk) begin
    metric      <= MetricW'(half_power[0]) + MetricW'(half_power[1]);
    metric_slot <= half_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid  <= 1'b0;
      segment_valid <= 1'b0;
      half_valid    <= 1'b0;
      metric_valid  <= 1'b0;
      result_valid  <= 1'b0;
    end else begin
      square_valid  <= emitting;
      segment_valid <= square_valid;
      half_valid    <= segment_valid;
      metric_valid  <= half_valid;
      result_valid  <= metric_valid && metric_slot.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Best candidate
  // ---------------------------------------------------------------------------
  // The earliest candidate wins a tie. The metric after the best one is taken
  // from the next candidate, and the one before from the previous.
  logic [MetricW-1:0] metric_previous;
  logic               want_after;
  logic               better;

  assign better = metric_slot.first || (metric > result.metric);

  always_ff @(posedge clk) begin
    if (metric_valid) begin
      metric_previous <= metric;
      if (better) begin
        result.metric        <= metric;
        result.metric_before <= metric_previous;
        result.best          <= metric_slot.sums;
        result.position      <= metric_slot.position;
        want_after           <= 1'b1;
      end else if (want_after) begin
        result.metric_after <= metric;
        want_after          <= 1'b0;
      end
      if (metric_slot.last) begin
        result.window    <= region_window;
        result.threshold <= region_threshold;
      end
    end
  end

endmodule
