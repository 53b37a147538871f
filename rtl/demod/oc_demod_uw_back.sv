// =============================================================================
// oc_demod_uw_back.sv : UW detection and burst estimates
// =============================================================================

module oc_demod_uw_back
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
  import oc_demod_tables_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  search_t   in,
    output logic      out_valid,
    output estimate_t out_estimate
);

  localparam int unsigned ScaledW = MetricW + 4;
  localparam int unsigned HalfW = ScaledW / 2;
  localparam int unsigned MagnitudeW = 19;
  localparam int unsigned CordicShiftW = 6;
  localparam int unsigned LengthW = 5;
  localparam int unsigned FractionW = 7;
  localparam int unsigned ExponentW = 7;
  localparam int unsigned EarlyDepth = 4;
  localparam int unsigned MuMagnitudeW = MuW - 1;
  localparam int unsigned PulseW = 11;
  localparam int unsigned ScaledGainW = GainW + PulseW;

  // Metric of a region with no correlation at all
  localparam logic signed [Db16W-1:0] MetricFloor = -Db16W'(2048);

  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic signed [CrossW-1:0] cross_t;

  typedef struct packed {
    logic                      detected;
    logic signed [Db16W-1:0]   metric;
    logic signed [TimingW-1:0] timing;
    logic [T0W-1:0]            t0;
    logic [WindowW-1:0]        window;
    logic [MuMagnitudeW-1:0]   mu_magnitude;
  } early_t;

  // ---------------------------------------------------------------------------
  // Detection
  // ---------------------------------------------------------------------------
  // T E is built from thirds of E, so that each product stays within 10 x 10
  // bits, and joined over two stages. 16 M >= T E is then decided over two
  // more.
  localparam int unsigned PartW = EnergyW / 3;
  localparam int unsigned TePartW = ThresholdW + PartW;

  logic                     detect_valid  [4];
  logic    [ TePartW-1:0]   te_part       [3];
  logic    [     HalfW:0]   te_low;
  logic    [ScaledW-HalfW-1:0] te_high_part;
  scaled_t                  te;
  scaled_t                  scaled_metric;
  logic                     high_greater;
  logic                     high_equal;
  logic                     low_at_least;
  logic                     detected;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int part = 0; part < 3; part++) begin
        te_part[part] <= TePartW'(in.threshold) * TePartW'(in.best.energy[part*PartW+:PartW]);
      end
    end
    if (detect_valid[0]) begin
      te_low        <= (HalfW + 1)'(te_part[0]) + (HalfW + 1)'({te_part[1][PartW-1:0], PartW'(0)});
      te_high_part  <= (ScaledW - HalfW)'(te_part[2]) + (ScaledW - HalfW)'(te_part[1] >> PartW);
      scaled_metric <= {in.metric, 4'b0};
    end
    if (detect_valid[1]) begin
      te <= {te_high_part + (ScaledW - HalfW)'(te_low[HalfW]), te_low[HalfW-1:0]};
    end
    if (detect_valid[2]) begin
      high_greater <= scaled_metric[ScaledW-1:HalfW] > te[ScaledW-1:HalfW];
      high_equal   <= scaled_metric[ScaledW-1:HalfW] == te[ScaledW-1:HalfW];
      low_at_least <= scaled_metric[HalfW-1:0] >= te[HalfW-1:0];
    end
    if (detect_valid[3]) begin
      detected <= high_greater || (high_equal && low_at_least);
    end
  end

  // ---------------------------------------------------------------------------
  // Metric
  // ---------------------------------------------------------------------------
  logic                      log_in_valid;
  logic        [ScaledW-1:0] log_in_value;
  logic                      log_out_valid;
  logic        [  Db16W-1:0] log_db;
  logic                      log_zero;
  logic                      log_tag;
  logic        [  Db16W-1:0] metric_db;
  logic                      metric_zero;
  logic signed [  Db16W-1:0] metric;

  // M first, then 16 E in the next cycle
  assign log_in_valid = in_valid || detect_valid[0];
  assign log_in_value = detect_valid[0] ? ScaledW'({in.best.energy, 4'b0}) : ScaledW'(in.metric);

  oc_demod_log2db #(
      .InW (ScaledW),
      .TagW(1)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_value (log_in_value),
      .in_tag   (detect_valid[0]),
      .out_valid(log_out_valid),
      .out_db   (log_db),
      .out_zero (log_zero),
      .out_tag  (log_tag)
  );

  // Both D values lie within 0 to 1926, so their difference always fits
  always_ff @(posedge clk) begin
    if (log_out_valid && !log_tag) begin
      metric_db   <= log_db;
      metric_zero <= log_zero;
    end
    if (log_out_valid && log_tag) begin
      metric <= metric_zero ? MetricFloor : $signed(metric_db) - $signed(log_db);
    end
  end

  // ---------------------------------------------------------------------------
  // Timing fraction
  // ---------------------------------------------------------------------------
  localparam int unsigned PlaceW = CandidateW + WindowW;

  logic                                   mu_valid;
  logic signed [                 MuW-1:0] mu;
  logic        [              PlaceW-1:0] mu_place;
  logic        [          CandidateW-1:0] mu_position;
  logic        [             WindowW-1:0] mu_window;
  logic                                   early_push;
  early_t                                 early_in;
  early_t                                 early_out;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                                   early_ready;
  logic                                   early_valid;
  logic        [$clog2(EarlyDepth+1)-1:0] early_count;
  // verilator lint_on UNUSEDSIGNAL

  oc_demod_uw_div #(
      .TagW(PlaceW)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_best  (in.metric),
      .in_before(in.metric_before),
      .in_after (in.metric_after),
      .in_first (in.position == '0),
      .in_last  (in.position == CandidateW'(4 * in.window)),
      .in_tag   ({in.position, in.window}),
      .out_valid(mu_valid),
      .out_mu   (mu),
      .out_tag  (mu_place)
  );

  assign {mu_position, mu_window} = mu_place;

  // Detection and metric are final five cycles after the search result and
  // give way to the next result's eight cycles later, ahead of the timing
  // fraction at sixteen. They are held once more at ten.
  localparam int unsigned HoldDelay = 10;

  logic        [HoldDelay-1:0] hold_delay;
  logic                        hold_take;
  logic                        detected_held;
  logic signed [    Db16W-1:0] metric_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_delay <= '0;
    end else begin
      hold_delay <= {hold_delay[HoldDelay-2:0], in_valid};
    end
  end

  assign hold_take = hold_delay[HoldDelay-1];

  always_ff @(posedge clk) begin
    if (hold_take) begin
      detected_held <= detected;
      metric_held   <= metric;
    end
  end

  always_ff @(posedge clk) begin
    if (mu_valid) begin
      early_in.detected <= detected_held;
      early_in.metric <= metric_held;
      early_in.timing <= TimingW'(16 * (int'(mu_position) - 2 * int'(mu_window)) + int'(mu));
      early_in.t0       <= T0W'(16 * (UwSymbols / 2 - 2 * int'(mu_window) + int'(mu_position)) + int'(mu));
      early_in.window   <= mu_window;
      early_in.mu_magnitude <= MuMagnitudeW'(mu[MuW-1] ? -mu : mu);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_push <= 1'b0;
    end else begin
      early_push <= mu_valid;
    end
  end

  // The early results wait for the CORDIC path, at most three regions deep
  oc_fifo #(
      .Width($bits(early_t)),
      .Depth(EarlyDepth)
  ) u_early (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (early_push),
      .in_ready (early_ready),
      .in_data  (early_in),
      .out_valid(early_valid),
      .out_ready(out_valid),
      .out_data (early_out),
      .count    (early_count)
  );

  // ---------------------------------------------------------------------------
  // Frequency products
  // ---------------------------------------------------------------------------
  // Segment pairs (1, 0), (2, 1) and (3, 2) pass the products over three
  // cycles while the search result is held. Each correlation is split into a
  // signed high and an unsigned low half of HalfCorrW bits, so that every
  // product is 9 by 9 bits. The quarter products are summed by weight (high
  // by high, the middle terms, low by low), and the weights are joined over
  // two cycles at the end, because a multiply or add over the whole width
  // does not fit the cycle.
  localparam int unsigned HalfCorrW = CorrW / 2;
  localparam int unsigned QuarterW = 2 * HalfCorrW + 2;
  localparam int unsigned WeightW = QuarterW + 4;
  localparam int unsigned JoinW = WeightW + 1;

  typedef logic signed [QuarterW-1:0] quarter_t;
  typedef logic signed [WeightW-1:0] weight_t;

  typedef struct packed {
    quarter_t high;
    quarter_t middle_high_low;
    quarter_t middle_low_high;
    quarter_t low;
  } quarters_t;

  typedef struct packed {
    weight_t high;
    weight_t middle;
    weight_t low;
  } weights_t;

  function automatic quarters_t quarters(input logic signed [CorrW-1:0] a,
                                         input logic signed [CorrW-1:0] b);
    logic signed [HalfCorrW-1:0] a_high;
    logic signed [HalfCorrW-1:0] b_high;
    logic signed [  HalfCorrW:0] a_low;
    logic signed [  HalfCorrW:0] b_low;
    quarters_t                   result;
    a_high                = a[CorrW-1:HalfCorrW];
    b_high                = b[CorrW-1:HalfCorrW];
    a_low                 = {1'b0, a[HalfCorrW-1:0]};
    b_low                 = {1'b0, b[HalfCorrW-1:0]};
    result.high           = a_high * b_high;
    result.middle_high_low = a_high * b_low;
    result.middle_low_high = a_low * b_high;
    result.low            = a_low * b_low;
    return result;
  endfunction

  // Weights of a sum or a difference of two products
  function automatic weights_t weigh(input quarters_t first, input quarters_t second,
                                     input logic subtract);
    weights_t result;
    if (subtract) begin
      result.high  = WeightW'(first.high) - WeightW'(second.high);
      result.middle = WeightW'(first.middle_high_low) + WeightW'(first.middle_low_high)
                   - WeightW'(second.middle_high_low) - WeightW'(second.middle_low_high);
      result.low   = WeightW'(first.low) - WeightW'(second.low);
    end else begin
      result.high  = WeightW'(first.high) + WeightW'(second.high);
      result.middle = WeightW'(first.middle_high_low) + WeightW'(first.middle_low_high)
                   + WeightW'(second.middle_high_low) + WeightW'(second.middle_low_high);
      result.low   = WeightW'(first.low) + WeightW'(second.low);
    end
    return result;
  endfunction

  function automatic weights_t add_weights(input weights_t a, input weights_t b);
    weights_t result;
    result.high  = a.high + b.high;
    result.middle = a.middle + b.middle;
    result.low   = a.low + b.low;
    return result;
  endfunction

  logic        [        7:0] step;
  logic                      sum_done;
  logic                      phase_step;
  corr_t                     later;
  corr_t                     earlier;
  corr_t                     later_q;
  corr_t                     earlier_q;
  corr_t                     phase_corr;
  quarters_t                 re_re;
  quarters_t                 im_im;
  quarters_t                 im_re;
  quarters_t                 re_im;
  weights_t                  weight_re;
  weights_t                  weight_im;
  logic signed [  JoinW-1:0] join_low_re;
  logic signed [  JoinW-1:0] join_low_im;
  weight_t                   join_high_re;
  weight_t                   join_high_im;
  logic [CrossW-CorrW-1:0]   top_re;
  logic [CrossW-CorrW-1:0]   top_im;
  cross_t                    sum_re;
  cross_t                    sum_im;

  always_comb begin
    later   = in.best.corr[1];
    earlier = in.best.corr[0];
    if (step[0]) begin
      later   = in.best.corr[2];
      earlier = in.best.corr[1];
    end else if (step[1]) begin
      later   = in.best.corr[3];
      earlier = in.best.corr[2];
    end
  end

  // The last segment is kept for the phase, which enters the CORDIC in the
  // cycle after the search result is gone
  always_ff @(posedge clk) begin
    if (step[ResultHold-2]) begin
      phase_corr <= in.best.corr[3];
    end
  end

  always_ff @(posedge clk) begin
    later_q   <= later;
    earlier_q <= earlier;
    re_re     <= quarters(later_q.re, earlier_q.re);
    im_im     <= quarters(later_q.im, earlier_q.im);
    im_re     <= quarters(later_q.im, earlier_q.re);
    re_im     <= quarters(later_q.re, earlier_q.im);
    if (step[1]) begin
      weight_re <= weigh(re_re, im_im, 1'b0);
      weight_im <= weigh(im_re, re_im, 1'b1);
    end else if (step[2] || step[3]) begin
      weight_re <= add_weights(weight_re, weigh(re_re, im_im, 1'b0));
      weight_im <= add_weights(weight_im, weigh(im_re, re_im, 1'b1));
    end
    if (step[4]) begin
      join_low_re  <= JoinW'(weight_re.low) + JoinW'({weight_re.middle[HalfCorrW-1:0], {HalfCorrW{1'b0}}});
      join_low_im  <= JoinW'(weight_im.low) + JoinW'({weight_im.middle[HalfCorrW-1:0], {HalfCorrW{1'b0}}});
      join_high_re <= weight_re.high + (weight_re.middle >>> HalfCorrW);
      join_high_im <= weight_im.high + (weight_im.middle >>> HalfCorrW);
    end
    if (step[5]) begin
      sum_re <= {top_re, join_low_re[CorrW-1:0]};
      sum_im <= {top_im, join_low_im[CorrW-1:0]};
    end
  end

  assign top_re = (CrossW - CorrW)'(join_high_re + WeightW'(join_low_re >>> CorrW));
  assign top_im = (CrossW - CorrW)'(join_high_im + WeightW'(join_low_im >>> CorrW));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[6:0], in_valid};
    end
  end

  assign sum_done   = step[6];
  assign phase_step = step[7];

  // ---------------------------------------------------------------------------
  // Angles
  // ---------------------------------------------------------------------------
  // The frequency sum enters first and the last segment one cycle later
  logic                           cordic_in_valid;
  cross_t                         cordic_x;
  cross_t                         cordic_y;
  logic                           cordic_valid;
  logic signed [      AngleW-1:0] cordic_angle;
  logic        [  MagnitudeW-1:0] cordic_magnitude;
  logic        [CordicShiftW-1:0] cordic_shift;
  logic                           cordic_tag;

  assign cordic_in_valid = sum_done || phase_step;
  assign cordic_x = phase_step ? CrossW'(phase_corr.re) : sum_re;
  assign cordic_y = phase_step ? CrossW'(phase_corr.im) : sum_im;

  oc_demod_cordic #(
      .InW      (CrossW),
      .Normalize(1'b1),
      .TagW     (1)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cordic_in_valid),
      .in_x         (cordic_x),
      .in_y         (cordic_y),
      .in_tag       (phase_step),
      .out_valid    (cordic_valid),
      .out_angle    (cordic_angle),
      .out_magnitude(cordic_magnitude),
      .out_shift    (cordic_shift),
      .out_tag      (cordic_tag)
  );

  // ---------------------------------------------------------------------------
  // Frequency and phase
  // ---------------------------------------------------------------------------
  logic signed [AngleW-1:0] freq;
  logic signed [PhaseW-1:0] freq_half;
  logic        [PhaseW-1:0] phase64;
  logic signed [  PhaseW:0] freq_17;

  assign freq_17 = ($signed(
      (PhaseW + 1)'(cordic_angle)
  ) <<< 4) + $signed(
      (PhaseW + 1)'(cordic_angle)
  );

  always_ff @(posedge clk) begin
    if (cordic_valid && !cordic_tag) begin
      freq      <= cordic_angle;
      freq_half <= PhaseW'(freq_17 >>> 1);
    end
    if (cordic_valid && cordic_tag) begin
      phase64 <= {cordic_angle, 4'b0} + freq_half;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain
  // ---------------------------------------------------------------------------
  logic                           length_valid;
  logic        [  MagnitudeW-1:0] length_magnitude;
  logic        [     LengthW-1:0] length;
  logic        [CordicShiftW-1:0] length_shift;
  logic                           length_zero;
  logic        [     LengthW-1:0] leading;
  logic                           mantissa_valid;
  logic        [   FractionW-1:0] mantissa;
  logic signed [   ExponentW-1:0] exponent;
  logic                           table_valid;
  logic        [       GainW-1:0] table_gain;
  logic        [      PulseW-1:0] pulse;
  logic        [  GainShiftW-1:0] table_shift;
  logic                           product_valid;
  logic        [ ScaledGainW-1:0] gain_product;
  logic        [  GainShiftW-1:0] product_shift;
  logic                           gain_valid;
  logic        [       GainW-1:0] gain;
  logic        [  GainShiftW-1:0] gain_shift;

  function automatic logic [PulseW-1:0] pulse_table(input logic [MuMagnitudeW-1:0] index);
    logic [PulseW-1:0] value;
    case (index)
      4'd0:    value = 11'd1024;
      4'd1:    value = 11'd1022;
      4'd2:    value = 11'd1017;
      4'd3:    value = 11'd1009;
      4'd4:    value = 11'd997;
      4'd5:    value = 11'd982;
      4'd6:    value = 11'd965;
      4'd7:    value = 11'd944;
      default: value = 11'd920;
    endcase
    return value;
  endfunction

  always_comb begin
    leading = '0;
    for (int bit_index = 0; bit_index < MagnitudeW; bit_index++) begin
      if (cordic_magnitude[bit_index]) begin
        leading = LengthW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    length_magnitude <= cordic_magnitude;
    length           <= leading;
    length_shift     <= cordic_shift;
    length_zero      <= (cordic_magnitude == '0);
  end

  always_ff @(posedge clk) begin
    if (length_zero) begin
      mantissa <= '0;
      exponent <= '0;
    end else begin
      if (length >= LengthW'(FractionW)) begin
        mantissa <= FractionW'(length_magnitude >> (length - LengthW'(FractionW)));
      end else begin
        mantissa <= FractionW'(length_magnitude << (LengthW'(FractionW) - length));
      end
      exponent <= $signed(
          ExponentW'(length)
      ) - ExponentW'(FractionW) + $signed(
          ExponentW'(length_shift)
      );
    end
  end

  // The head of the early FIFO is this region's entry, pushed well before the
  // CORDIC path gets here
  always_ff @(posedge clk) begin
    table_gain  <= gain_table(mantissa);
    pulse       <= pulse_table(early_out.mu_magnitude);
    table_shift <= GainShiftW'(exponent + ExponentW'(8));
  end

  always_ff @(posedge clk) begin
    gain_product  <= ScaledGainW'(table_gain) * ScaledGainW'(pulse);
    product_shift <= table_shift;
  end

  // Rounding add in a stage of its own, after the multiply
  always_ff @(posedge clk) begin
    gain       <= GainW'((gain_product + ScaledGainW'(512)) >> 10);
    gain_shift <= product_shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_valid   <= 1'b0;
      mantissa_valid <= 1'b0;
      table_valid    <= 1'b0;
      product_valid  <= 1'b0;
      gain_valid     <= 1'b0;
    end else begin
      length_valid   <= cordic_valid && cordic_tag;
      mantissa_valid <= length_valid;
      table_valid    <= mantissa_valid;
      product_valid  <= table_valid;
      gain_valid     <= product_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate
  // ---------------------------------------------------------------------------
  assign out_valid = gain_valid;

  always_comb begin
    out_estimate            = '0;
    out_estimate.detected   = early_out.detected;
    out_estimate.metric     = early_out.metric;
    out_estimate.timing     = early_out.timing;
    out_estimate.freq       = freq;
    out_estimate.phase64    = phase64;
    out_estimate.t0         = early_out.t0;
    out_estimate.gain       = gain;
    out_estimate.gain_shift = gain_shift;
    out_estimate.window     = early_out.window;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_valid <= '{default: 1'b0};
    end else begin
      detect_valid[0] <= in_valid;
      for (int stage = 1; stage < 4; stage++) begin
        detect_valid[stage] <= detect_valid[stage-1];
      end
    end
  end

endmodule
