// =============================================================================
// oc_demod_uw_corr.sv : UW correlator and energy accumulators
// =============================================================================

module oc_demod_uw_corr
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic       [         127:0] uw,
    input  logic                        in_valid,
    input  logic       [     BeatW-1:0] in_data,
    input  logic       [     BeatW-1:0] in_data_next,
    input  logic       [    IndexW-1:0] in_index,
    input  logic                        in_final,
    input  logic       [   WindowW-1:0] in_window,
    input  logic       [ThresholdW-1:0] in_threshold,
    output logic                        load,
    output logic       [   WindowW-1:0] load_window,
    output logic       [ThresholdW-1:0] load_threshold,
    output candidate_t [Candidates-1:0] sums
);

  // Candidate pairs 2q and 2q + 1 use the same UW symbols
  localparam int unsigned Pairs = Candidates / 2 + 1;
  localparam int unsigned LineLength = Pairs + 1;
  localparam int unsigned UwIndexW = 8;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic signed [UwIndexW-1:0] uw_index_t;

  // Sums and differences of one sample, from which every UW rotation is picked
  typedef struct packed {
    term_t plus;
    term_t minus;
    term_t plus_negated;
    term_t minus_negated;
  } rotation_t;

  typedef struct packed {
    logic                  first;
    logic                  final_beat;
    logic [WindowW-1:0]    window;
    logic [ThresholdW-1:0] threshold;
  } tag_t;

  // UW symbols k0 and k1 = k0 + 1 seen by a candidate pair in one cycle
  typedef struct packed {
    logic       valid_early;
    logic       valid_late;
    logic [1:0] segment_early;
    logic [1:0] segment_late;
  } span_t;

  // ---------------------------------------------------------------------------
  // Response register
  // ---------------------------------------------------------------------------
  // Samples 4j to 4j + 3 of the region
  logic    response_valid;
  sample_t response_re [4];
  sample_t response_im [4];
  tag_t    response_tag;
  logic [IndexW-1:0] response_index;

  always_ff @(posedge clk) begin
    response_re[0] <= in_data[0+:SampleW];
    response_im[0] <= in_data[SampleW+:SampleW];
    response_re[1] <= in_data[2*SampleW+:SampleW];
    response_im[1] <= in_data[3*SampleW+:SampleW];
    response_re[2] <= in_data_next[0+:SampleW];
    response_im[2] <= in_data_next[SampleW+:SampleW];
    response_re[3] <= in_data_next[2*SampleW+:SampleW];
    response_im[3] <= in_data_next[3*SampleW+:SampleW];
    response_index <= in_index;
    response_tag <= '{
        first: (in_index == '0),
        final_beat: in_final,
        window: in_window,
        threshold: in_threshold
    };
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic    square_valid;
  sample_t square_re_sample[4];
  sample_t square_im_sample[4];
  square_t square_re [4];
  square_t square_im [4];
  tag_t    square_tag;
  logic [IndexW-1:0] square_index;

  always_ff @(posedge clk) begin
    for (int sample = 0; sample < 4; sample ++) begin
      square_re[sample]        <= square_t'(response_re[sample] * response_re[sample]);
      square_im[sample]        <= square_t'(response_im[sample] * response_im[sample]);
      square_re_sample[sample] <= response_re[sample];
      square_im_sample[sample] <= response_im[sample];
    end
    square_tag   <= response_tag;
    square_index <= response_index;
  end

  // ---------------------------------------------------------------------------
  // Sample powers
  // ---------------------------------------------------------------------------
  logic    power_valid;
  sample_t power_re_sample[4];
  sample_t power_im_sample[4];
  power_t  power [4];
  tag_t    power_tag;
  logic [IndexW-1:0] power_index;

  always_ff @(posedge clk) begin
    for (int sample = 0; sample < 4; sample ++) begin
      power[sample]           <= power_t'(square_re[sample]) + power_t'(square_im[sample]);
      power_re_sample[sample] <= square_re_sample[sample];
      power_im_sample[sample] <= square_im_sample[sample];
    end
    power_tag   <= square_tag;
    power_index <= square_index;
  end

  // ---------------------------------------------------------------------------
  // Terms and UW line
  // ---------------------------------------------------------------------------
  logic                            term_valid;
  rotation_t                       rotation   [4];
  power_t                          term_power [4];
  tag_t                            term_tag;
  span_t     [     Pairs-1:0]      span;
  logic      [LineLength-1:0][1:0] line;
  logic      [           3:0]      uw_next;

  // UW symbols 2j and 2j + 1 enter the line, two per beat pair
  assign uw_next = uw[4*power_index[4:0]+:4];

  always_ff @(posedge clk) begin
    for (int sample = 0; sample < 4; sample ++) begin
      rotation[sample].plus <= term_t'(power_re_sample[sample]) + term_t'(power_im_sample[sample]);
      rotation[sample].minus <= term_t'(power_im_sample[sample]) - term_t'(power_re_sample[sample]);
      rotation[sample].plus_negated <=
          -term_t'(power_re_sample[sample]) - term_t'(power_im_sample[sample]);
      rotation[sample].minus_negated <=
          term_t'(power_re_sample[sample]) - term_t'(power_im_sample[sample]);
      term_power[sample] <= power[sample];
    end
    term_tag <= power_tag;
  end

  always_ff @(posedge clk) begin
    if (power_valid) begin
      line <= {line[LineLength-3:0], uw_next[1:0], uw_next[3:2]};
    end
  end

  for (genvar q = 0; q < Pairs; q++) begin : g_span
    uw_index_t early;
    uw_index_t late;

    assign early = uw_index_t'({power_index, 1'b0}) - uw_index_t'(q);
    assign late  = early + uw_index_t'(1);

    always_ff @(posedge clk) begin
      span[q] <= '{
          valid_early: (early >= 0) && (early < uw_index_t'(UwSymbols)),
          valid_late: (late >= 0) && (late < uw_index_t'(UwSymbols)),
          segment_early: early[5:4],
          segment_late: late[5:4]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // r conj(u) with u = (1 - 2 b0) + j (1 - 2 b1), index {b0, b1}
  function automatic corr_t rotate(input rotation_t value, input logic [1:0] symbol);
    corr_t result;
    unique case ({
      symbol[0], symbol[1]
    })
      2'b00: begin
        result.re = CorrW'(value.plus);
        result.im = CorrW'(value.minus);
      end
      2'b01: begin
        result.re = CorrW'(value.minus_negated);
        result.im = CorrW'(value.plus);
      end
      2'b10: begin
        result.re = CorrW'(value.minus);
        result.im = CorrW'(value.plus_negated);
      end
      default: begin
        result.re = CorrW'(value.plus_negated);
        result.im = CorrW'(value.minus_negated);
      end
    endcase
    return result;
  endfunction

  localparam int unsigned EnergyLowW = EnergyW / 2;
  localparam int unsigned EnergyHighW = EnergyW - EnergyLowW;

  for (genvar p = 0; p < Candidates; p++) begin : g_candidate
    localparam int unsigned Pair = p / 2;
    localparam int unsigned Parity = p % 2;

    logic   [ EnergyLowW-1:0] energy_low;
    logic   [EnergyHighW-1:0] energy_high;
    logic   [            1:0] energy_carry;
    corr_t                    early_term;
    corr_t                    late_term;
    power_t                   early_power;
    power_t                   late_power;
    span_t                    this_span;

    assign this_span   = span[Pair];


    assign early_term  = rotate(rotation[Parity], line[Pair+1]);
    assign late_term   = rotate(rotation[Parity+2], line[Pair]);

    // The sample powers enter the accumulator's add as operands of their own.
    // The accumulator is kept in two halves, with the lower half's carry added
    // to the upper half a cycle later, because a carry over the whole width
    // does not fit the cycle. The energy is the halves with that carry.
    assign early_power = this_span.valid_early ? term_power[Parity] : '0;
    assign late_power  = this_span.valid_late ? term_power[Parity+2] : '0;

    always_ff @(posedge clk) begin
      if (term_valid) begin
        logic [EnergyLowW+1:0] low_sum;
        low_sum = (term_tag.first ? '0 : (EnergyLowW + 2)'(energy_low))
                + (EnergyLowW + 2)'(early_power[EnergyLowW-1:0])
                + (EnergyLowW + 2)'(late_power[EnergyLowW-1:0]);
        energy_low <= low_sum[EnergyLowW-1:0];
        energy_carry <= low_sum[EnergyLowW+1:EnergyLowW];
        energy_high  <= (term_tag.first ? '0 : energy_high + EnergyHighW'(energy_carry))
                      + EnergyHighW'(early_power >> EnergyLowW)
                      + EnergyHighW'(late_power >> EnergyLowW);
      end
    end

    assign sums[p].energy = {energy_high + EnergyHighW'(energy_carry), energy_low};

    // Both terms enter the accumulator's add as operands of their own, so
    // that no add of the two comes first.
    for (genvar s = 0; s < Segments; s++) begin : g_segment
      logic  early_here;
      logic  late_here;
      corr_t early_add;
      corr_t late_add;
      corr_t sum;

      assign early_here = this_span.valid_early && (this_span.segment_early == 2'(s));
      assign late_here  = this_span.valid_late && (this_span.segment_late == 2'(s));
      assign early_add  = early_here ? early_term : '0;
      assign late_add   = late_here ? late_term : '0;

      always_ff @(posedge clk) begin
        if (term_valid) begin
          sum.re <= (term_tag.first ? '0 : sum.re) + early_add.re + late_add.re;
          sum.im <= (term_tag.first ? '0 : sum.im) + early_add.im + late_add.im;
        end
      end

      assign sums[p].corr[s] = sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Region end
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
      square_valid   <= 1'b0;
      power_valid    <= 1'b0;
      term_valid     <= 1'b0;
      load           <= 1'b0;
    end else begin
      response_valid <= in_valid;
      square_valid   <= response_valid;
      power_valid    <= square_valid;
      term_valid     <= power_valid;
      load           <= term_valid && term_tag.final_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid && term_tag.final_beat) begin
      load_window    <= term_tag.window;
      load_threshold <= term_tag.threshold;
    end
  end

endmodule
