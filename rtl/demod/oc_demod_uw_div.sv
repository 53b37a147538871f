// =============================================================================
// oc_demod_uw_div.sv : timing fraction by restoring division
// =============================================================================

module oc_demod_uw_div
  import oc_demod_uw_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic        [MetricW-1:0] in_best,
    input  logic        [MetricW-1:0] in_before,
    input  logic        [MetricW-1:0] in_after,
    input  logic                      in_first,
    input  logic                      in_last,
    input  logic        [   TagW-1:0] in_tag,
    output logic                      out_valid,
    output logic signed [    MuW-1:0] out_mu,
    output logic        [   TagW-1:0] out_tag
);

  // f = floor((64 |N| + Q) / (2 Q)) is at most 32 because |N| <= Q at the
  // earliest maximum, and so is f at an edge, where N is the inner metric and
  // Q the best. Six quotient bits are developed, one per two stages. Both
  // tables map every quotient above 30 to 8, which also covers min(32, f).
  localparam int unsigned QuotientBits = 6;
  localparam int unsigned CurveW = MetricW + 2;
  localparam int unsigned RemainderW = MetricW + 7;
  localparam int unsigned Stages = 2 * QuotientBits + 4;

  typedef logic [CurveW-1:0] curve_t;
  typedef logic [RemainderW-1:0] remainder_t;

  // Fraction kinds. A best metric of 0, or W = 0, gives no fraction.
  typedef enum logic [1:0] {
    FitParabola,
    FitEdge,
    FitNone
  } fit_e;

  logic        [Stages-1:0] valid;

  // ---------------------------------------------------------------------------
  // Slope and curvature
  // ---------------------------------------------------------------------------
  // At an edge the missing neighbour reads as 0 and the best metric is not
  // doubled, so N is the inner metric, signed toward it, and Q the best. The
  // edge flags come from a compare on the best position, so each case is
  // formed beside the full subtraction and chosen after it.
  logic                     on_edge;
  logic signed [CurveW-1:0] slope_full;
  logic signed [CurveW-1:0] slope_first;
  logic signed [CurveW-1:0] slope_last;
  curve_t                   rise_full;
  fit_e                     fit_in;

  assign on_edge     = in_first || in_last;
  assign slope_full  = $signed(CurveW'(in_after)) - $signed(CurveW'(in_before));
  assign slope_first = $signed(CurveW'(in_after));
  assign slope_last  = -$signed(CurveW'(in_before));
  assign rise_full   = {1'b0, in_best, 1'b0} - CurveW'(in_before);

  always_comb begin
    if ((in_first && in_last) || (in_best == '0)) begin
      fit_in = FitNone;
    end else if (on_edge) begin
      fit_in = FitEdge;
    end else begin
      fit_in = FitParabola;
    end
  end

  logic signed [ CurveW-1:0] slope;
  curve_t                    rise;
  logic        [MetricW-1:0] after_1;
  fit_e                      fit_1;
  logic        [   TagW-1:0] tag_1;

  always_ff @(posedge clk) begin
    if (in_first) begin
      slope <= slope_first;
    end else if (in_last) begin
      slope <= slope_last;
    end else begin
      slope <= slope_full;
    end
    rise    <= on_edge ? CurveW'(in_best) : rise_full;
    after_1 <= on_edge ? '0 : in_after;
    fit_1   <= fit_in;
    tag_1   <= in_tag;
  end

  curve_t            curvature;
  curve_t            slope_magnitude;
  logic              negative_2;
  fit_e              fit_2;
  logic   [TagW-1:0] tag_2;

  always_ff @(posedge clk) begin
    curvature       <= rise - CurveW'(after_1);
    slope_magnitude <= slope[CurveW-1] ? curve_t'(-slope) : curve_t'(slope);
    negative_2      <= slope[CurveW-1];
    fit_2           <= fit_1;
    tag_2           <= tag_1;
  end

  // ---------------------------------------------------------------------------
  // Quotient bits
  // ---------------------------------------------------------------------------
  remainder_t                    remainder[QuotientBits+1];
  remainder_t                    divisor  [QuotientBits+1];
  logic       [QuotientBits-1:0] quotient [QuotientBits+1];
  logic                          negative [QuotientBits+1];
  fit_e                          fit_run  [QuotientBits+1];
  logic       [        TagW-1:0] tag_run  [QuotientBits+1];

  always_ff @(posedge clk) begin
    remainder[0] <= remainder_t'({slope_magnitude, 6'b0}) + remainder_t'(curvature);
    divisor[0]   <= remainder_t'({curvature, 1'b0});
    quotient[0]  <= '0;
    negative[0]  <= negative_2;
    fit_run[0]   <= fit_2;
    tag_run[0]   <= tag_2;
  end

  // Each trial subtraction takes two cycles, the lower half and its borrow
  // first, because one ripple over the whole remainder does not fit a cycle.
  localparam int unsigned LowW = RemainderW / 2;
  localparam int unsigned HighW = RemainderW - LowW;

  for (genvar step = 0; step < QuotientBits; step++) begin : g_step
    localparam int unsigned Weight = QuotientBits - 1 - step;

    remainder_t                    shifted;
    remainder_t                    held_remainder;
    logic       [       HighW-1:0] held_shifted;
    remainder_t                    held_divisor;
    logic       [          LowW:0] low;
    logic       [QuotientBits-1:0] held_quotient;
    logic                          held_negative;
    fit_e                          held_fit;
    logic       [        TagW-1:0] held_tag;
    logic       [         HighW:0] high;

    assign shifted = remainder_t'(divisor[step] << Weight);

    always_ff @(posedge clk) begin
      low            <= {1'b0, remainder[step][LowW-1:0]} - {1'b0, shifted[LowW-1:0]};
      held_remainder <= remainder[step];
      held_shifted   <= shifted[RemainderW-1:LowW];
      held_divisor   <= divisor[step];
      held_quotient  <= quotient[step];
      held_negative  <= negative[step];
      held_fit       <= fit_run[step];
      held_tag       <= tag_run[step];
    end

    assign high = {1'b0, held_remainder[RemainderW-1:LowW]}
                - {1'b0, held_shifted} - (HighW + 1)'(low[LowW]);

    always_ff @(posedge clk) begin
      if (!high[HighW]) begin
        remainder[step+1] <= {high[HighW-1:0], low[LowW-1:0]};
        quotient[step+1]  <= held_quotient | QuotientBits'(1 << Weight);
      end else begin
        remainder[step+1] <= held_remainder;
        quotient[step+1]  <= held_quotient;
      end
      divisor[step+1]  <= held_divisor;
      negative[step+1] <= held_negative;
      fit_run[step+1]  <= held_fit;
      tag_run[step+1]  <= held_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse correction and sign
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] mu_table(input logic [QuotientBits-1:0] fraction);
    logic [3:0] value;
    case (fraction)
      6'd0, 6'd1:                               value = 4'd0;
      6'd2, 6'd3, 6'd4:                         value = 4'd1;
      6'd5, 6'd6:                               value = 4'd2;
      6'd7, 6'd8, 6'd9, 6'd10:                  value = 4'd3;
      6'd11, 6'd12, 6'd13:                      value = 4'd4;
      6'd14, 6'd15, 6'd16, 6'd17:               value = 4'd5;
      6'd18, 6'd19, 6'd20, 6'd21, 6'd22:        value = 4'd6;
      6'd23, 6'd24, 6'd25, 6'd26, 6'd27, 6'd28: value = 4'd7;
      default:                                  value = 4'd8;
    endcase
    return value;
  endfunction

  // Offset toward the inner neighbour at an edge
  function automatic logic signed [MuW-1:0] edge_table(input logic [QuotientBits-1:0] fraction);
    logic signed [MuW-1:0] value;
    case (fraction)
      6'd0, 6'd1, 6'd2, 6'd3: value = -5'sd8;
      6'd4:                   value = -5'sd7;
      6'd5:                   value = -5'sd6;
      6'd6:                   value = -5'sd5;
      6'd7:                   value = -5'sd4;
      6'd8, 6'd9:             value = -5'sd3;
      6'd10:                  value = -5'sd2;
      6'd11:                  value = -5'sd1;
      6'd12, 6'd13:           value = 5'sd0;
      6'd14, 6'd15:           value = 5'sd1;
      6'd16, 6'd17:           value = 5'sd2;
      6'd18, 6'd19:           value = 5'sd3;
      6'd20, 6'd21:           value = 5'sd4;
      6'd22, 6'd23, 6'd24:    value = 5'sd5;
      6'd25, 6'd26, 6'd27:    value = 5'sd6;
      6'd28, 6'd29, 6'd30:    value = 5'sd7;
      default:                value = 5'sd8;
    endcase
    return value;
  endfunction

  logic signed [MuW-1:0] offset;

  always_comb begin
    if (fit_run[QuotientBits] == FitEdge) begin
      offset = edge_table(quotient[QuotientBits]);
    end else begin
      offset = $signed(MuW'(mu_table(quotient[QuotientBits])));
    end
  end

  always_ff @(posedge clk) begin
    if (fit_run[QuotientBits] == FitNone) begin
      out_mu <= '0;
    end else if (negative[QuotientBits]) begin
      out_mu <= -offset;
    end else begin
      out_mu <= offset;
    end
    out_tag <= tag_run[QuotientBits];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Stages-2:0], in_valid};
    end
  end

  assign out_valid = valid[Stages-1];

endmodule
