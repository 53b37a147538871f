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
  // Each square is built from the signed upper and unsigned lower halves of
  // its value, a^2 = h^2 2^(2H) + h l 2^(H+1) + l^2 with H = CorrW / 2, so
  // that every product is 9 by 9 bits. The eight squares are summed by
  // weight, and the weights are joined over two more stages, because a
  // multiply or a carry over the whole metric does not fit a cycle.
  localparam int unsigned Squares = 2 * Segments;
  localparam int unsigned HalfW = CorrW / 2;
  localparam int unsigned PieceW = 2 * HalfW + 2;
  localparam int unsigned SumW = PieceW + $clog2(Squares);
  localparam int unsigned MiddleShift = HalfW + 1;
  localparam int unsigned HighShift = 2 * HalfW;
  localparam int unsigned LowJoinW = SumW + 1;
  localparam int unsigned HighJoinW = MetricW - HighShift;

  typedef logic signed [PieceW-1:0] piece_t;
  typedef logic signed [SumW-1:0] sum_t;

  typedef struct packed {
    piece_t high;
    piece_t middle;
    piece_t low;
  } pieces_t;

  function automatic pieces_t pieces(input logic signed [CorrW-1:0] value);
    logic signed [HalfW-1:0] high;
    logic signed [  HalfW:0] low;
    pieces_t                 split;
    high         = value[CorrW-1:HalfW];
    low          = {1'b0, value[HalfW-1:0]};
    split.high   = high * high;
    split.middle = high * low;
    split.low    = low * low;
    return split;
  endfunction

  logic                   square_valid;
  slot_t                  square_slot;
  pieces_t                square       [Squares];
  logic                   part_valid;
  slot_t                  part_slot;
  sum_t                   part_high;
  sum_t                   part_middle;
  sum_t                   part_low;
  logic                   join_valid;
  slot_t                  join_slot;
  logic    [LowJoinW-1:0] join_low;
  sum_t                   join_high;
  logic                   metric_valid;
  slot_t                  metric_slot;
  logic    [ MetricW-1:0] metric;

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      square[2*s]   <= pieces(chain[0].corr[s].re);
      square[2*s+1] <= pieces(chain[0].corr[s].im);
    end
    square_slot <= '{
        first: (emit_position == '0),
        last: (emit_position == emit_last),
        position: emit_position,
        sums: chain[0]
    };
  end

  always_ff @(posedge clk) begin
    sum_t high;
    sum_t middle;
    sum_t low;
    high   = '0;
    middle = '0;
    low    = '0;
    for (int n = 0; n < Squares; n++) begin
      high   = high + sum_t'(square[n].high);
      middle = middle + sum_t'(square[n].middle);
      low    = low + sum_t'(square[n].low);
    end
    part_high   <= high;
    part_middle <= middle;
    part_low    <= low;
    part_slot   <= square_slot;
  end

  // The middle weight is split at the weight of the high one
  always_ff @(posedge clk) begin
    join_low  <= LowJoinW'(part_low)
               + LowJoinW'({part_middle[HighShift-MiddleShift-1:0], MiddleShift'(0)});
    join_high <= part_high + (part_middle >>> (HighShift - MiddleShift));
    join_slot <= part_slot;
  end

  always_ff @(posedge clk) begin
    metric <= {
      HighJoinW'(join_high + sum_t'(join_low[LowJoinW-1:HighShift])), join_low[HighShift-1:0]
    };
    metric_slot <= join_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      part_valid   <= 1'b0;
      join_valid   <= 1'b0;
      metric_valid <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      square_valid <= emitting;
      part_valid   <= square_valid;
      join_valid   <= part_valid;
      metric_valid <= join_valid;
      result_valid <= metric_valid && metric_slot.last;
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
