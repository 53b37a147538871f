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
  localparam int unsigned EnergyHalfW = EnergyW / 2;
  localparam int unsigned TeHalfW = ThresholdW + EnergyHalfW;
  localparam int unsigned MagnitudeW = 19;
  localparam int unsigned CordicShiftW = 6;
  localparam int unsigned LengthW = 5;
  localparam int unsigned FractionW = 7;
  localparam int unsigned ExponentW = 7;
  localparam int unsigned EarlyDepth = 4;

  // Metric of a region with no correlation at all
  localparam logic signed [Db16W-1:0] MetricFloor = -Db16W'(2048);

  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [CrossW-1:0] cross_t;

  typedef struct packed {
    logic                      detected;
    logic signed [Db16W-1:0]   metric;
    logic signed [TimingW-1:0] timing;
    logic [T0W-1:0]            t0;
    logic [WindowW-1:0]        window;
  } early_t;

  // ---------------------------------------------------------------------------
  // Detection
  // ---------------------------------------------------------------------------
  // T E is split in halves of E so that each product stays within 10 x 15
  // bits, and 16 M >= T E is decided over two stages.
  logic                  detect_valid  [3];
  logic    [TeHalfW-1:0] te_low;
  logic    [TeHalfW-1:0] te_high;
  scaled_t               te;
  scaled_t               scaled_metric;
  logic                  high_greater;
  logic                  high_equal;
  logic                  low_at_least;
  logic                  detected;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      te_low  <= TeHalfW'(in.threshold) * TeHalfW'(in.best.energy[EnergyHalfW-1:0]);
      te_high <= TeHalfW'(in.threshold) * TeHalfW'(in.best.energy[EnergyW-1:EnergyHalfW]);
    end
    if (detect_valid[0]) begin
      te            <= ScaledW'({te_high, EnergyHalfW'(0)}) + ScaledW'(te_low);
      scaled_metric <= {in.metric, 4'b0};
    end
    if (detect_valid[1]) begin
      high_greater <= scaled_metric[ScaledW-1:HalfW] > te[ScaledW-1:HalfW];
      high_equal   <= scaled_metric[ScaledW-1:HalfW] == te[ScaledW-1:HalfW];
      low_at_least <= scaled_metric[HalfW-1:0] >= te[HalfW-1:0];
    end
    if (detect_valid[2]) begin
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
      .in_edge  ((in.position == '0) || (in.position == CandidateW'(4 * in.window))),
      .in_tag   ({in.position, in.window}),
      .out_valid(mu_valid),
      .out_mu   (mu),
      .out_tag  (mu_place)
  );

  assign {mu_position, mu_window} = mu_place;

  always_ff @(posedge clk) begin
    if (mu_valid) begin
      early_in.detected <= detected;
      early_in.metric <= metric;
      early_in.timing <= TimingW'(16 * (int'(mu_position) - 2 * int'(mu_window)) + int'(mu));
      early_in.t0       <= T0W'(16 * (UwSymbols / 2 - 2 * int'(mu_window) + int'(mu_position)) + int'(mu));
      early_in.window   <= mu_window;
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
  // Segment pairs (1, 0), (2, 1) and (3, 2) share four multipliers over three
  // cycles while the search result is held.
  logic     [6:0] step;
  logic           sum_done;
  logic           phase_step;
  corr_t          later;
  corr_t          earlier;
  corr_t          later_q;
  corr_t          earlier_q;
  product_t       re_re;
  product_t       im_im;
  product_t       im_re;
  product_t       re_im;
  cross_t         cross_re;
  cross_t         cross_im;
  cross_t         sum_re;
  cross_t         sum_im;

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

  always_ff @(posedge clk) begin
    later_q   <= later;
    earlier_q <= earlier;
    re_re     <= ProductW'(later_q.re) * ProductW'(earlier_q.re);
    im_im     <= ProductW'(later_q.im) * ProductW'(earlier_q.im);
    im_re     <= ProductW'(later_q.im) * ProductW'(earlier_q.re);
    re_im     <= ProductW'(later_q.re) * ProductW'(earlier_q.im);
    cross_re  <= CrossW'(re_re) + CrossW'(im_im);
    cross_im  <= CrossW'(im_re) - CrossW'(re_im);
    if (step[2]) begin
      sum_re <= cross_re;
      sum_im <= cross_im;
    end else if (step[3] || step[4]) begin
      sum_re <= sum_re + cross_re;
      sum_im <= sum_im + cross_im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[5:0], in_valid};
    end
  end

  assign sum_done   = step[5];
  assign phase_step = step[6];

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
  assign cordic_x = phase_step ? CrossW'(in.best.corr[3].re) : sum_re;
  assign cordic_y = phase_step ? CrossW'(in.best.corr[3].im) : sum_im;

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
  logic                           gain_valid;
  logic        [       GainW-1:0] gain;
  logic        [  GainShiftW-1:0] gain_shift;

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

  always_ff @(posedge clk) begin
    gain       <= gain_table(mantissa);
    gain_shift <= GainShiftW'(exponent + ExponentW'(8));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_valid   <= 1'b0;
      mantissa_valid <= 1'b0;
      gain_valid     <= 1'b0;
    end else begin
      length_valid   <= cordic_valid && cordic_tag;
      mantissa_valid <= length_valid;
      gain_valid     <= mantissa_valid;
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
      detect_valid[0] <= 1'b0;
      detect_valid[1] <= 1'b0;
      detect_valid[2] <= 1'b0;
    end else begin
      detect_valid[0] <= in_valid;
      detect_valid[1] <= detect_valid[0];
      detect_valid[2] <= detect_valid[1];
    end
  end

endmodule
