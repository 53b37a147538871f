// =============================================================================
// oc_mcs_bursts.sv : CRA and RBDC burst counts by exact ceiling
// =============================================================================

module oc_mcs_bursts
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input recip_t [NumModcods-1:0] modcod_recip,

    // Decision
    input logic     in_valid,
    input demand_t  in_dem,
    input logic     in_served,
    input modcod_t  in_modcod,
    input payload_t in_payload,
    input rate_t    in_cra_kbps,
    input rate_t    in_rbdc_kbps,

    // Record with n_cra and n_rbdc filled in
    output logic    out_valid,
    output demand_t out_dem
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // n = ceil(X / D) with X = 64 x rate and D = 25 x payload. The quotient
  // estimate (X x recip) >> 22 reduces to (rate x recip) >> 16.
  localparam int unsigned Rates = 2;
  localparam int unsigned RateShift = 6;
  localparam int unsigned VolumeW = RateW + RateShift;
  localparam int unsigned DivisorW = PayloadW + 5;
  localparam int unsigned ProductW = RateW + RecipW;
  localparam int unsigned RateDigits = 2;
  localparam int unsigned RateDigitW = RateW / RateDigits;
  localparam int unsigned RecipDigits = 3;
  localparam int unsigned RecipDigitW = RecipW / RecipDigits;
  localparam int unsigned PartialW = RateDigitW + RecipDigitW;
  localparam int unsigned QuotientShift = RecipShift - RateShift;
  localparam int unsigned QuotientW = ProductW - QuotientShift;
  localparam int unsigned BackW = BurstCountW + DivisorW;
  localparam burst_count_t MaxBursts = '1;

  typedef logic [VolumeW-1:0] volume_t;
  typedef logic [DivisorW-1:0] divisor_t;
  typedef logic [QuotientW-1:0] quotient_t;
  typedef logic [BackW-1:0] back_t;
  typedef logic [PartialW-1:0] partial_t;

  // ---------------------------------------------------------------------------
  // Divisor and reciprocal
  // ---------------------------------------------------------------------------
  logic                 setup_valid;
  demand_t              setup_dem;
  logic                 setup_served;
  divisor_t             setup_divisor;
  recip_t               setup_recip;
  rate_t    [Rates-1:0] setup_rate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_valid <= 1'b0;
    end else begin
      setup_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      setup_dem <= in_dem;
      setup_served <= in_served;
      setup_divisor <= (divisor_t'(in_payload) << 4) + (divisor_t'(in_payload) << 3) +
          divisor_t'(in_payload);
      setup_recip <= modcod_recip[in_modcod];
      setup_rate[0] <= in_cra_kbps;
      setup_rate[1] <= in_rbdc_kbps;
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // The rate-by-reciprocal product is split into digit products that are
  // summed in the next stage, because the whole product does not fit in one
  // cycle.
  logic                                                  partial_valid;
  demand_t                                               partial_dem;
  logic                                                  partial_served;
  divisor_t                                              partial_divisor;
  rate_t    [Rates-1:0]                                  partial_rate;
  partial_t [Rates-1:0][RateDigits-1:0][RecipDigits-1:0] partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
    end else begin
      partial_valid <= setup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_valid) begin
      partial_dem     <= setup_dem;
      partial_served  <= setup_served;
      partial_divisor <= setup_divisor;
      partial_rate    <= setup_rate;
      for (int unsigned i = 0; i < Rates; i++) begin
        for (int unsigned a = 0; a < RateDigits; a++) begin
          for (int unsigned b = 0; b < RecipDigits; b++) begin
            partial[i][a][b] <= partial_t'(setup_rate[i][a*RateDigitW+:RateDigitW]) *
                partial_t'(setup_recip[b*RecipDigitW+:RecipDigitW]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quotient estimate
  // ---------------------------------------------------------------------------
  logic                                quotient_valid;
  demand_t                             quotient_dem;
  logic                                quotient_served;
  divisor_t                            quotient_divisor;
  rate_t     [Rates-1:0]               quotient_rate;
  logic      [Rates-1:0][ProductW-1:0] product;
  quotient_t [Rates-1:0]               quotient;

  always_comb begin
    for (int unsigned i = 0; i < Rates; i++) begin
      product[i] = '0;
      for (int unsigned a = 0; a < RateDigits; a++) begin
        for (int unsigned b = 0; b < RecipDigits; b++) begin
          product[i] += ProductW'(partial[i][a][b]) << (a * RateDigitW + b * RecipDigitW);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quotient_valid <= 1'b0;
    end else begin
      quotient_valid <= partial_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (partial_valid) begin
      quotient_dem     <= partial_dem;
      quotient_served  <= partial_served;
      quotient_divisor <= partial_divisor;
      quotient_rate    <= partial_rate;
      for (int unsigned i = 0; i < Rates; i++) begin
        quotient[i] <= quotient_t'(product[i] >> QuotientShift);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Product check
  // ---------------------------------------------------------------------------
  // The estimate is the floor or one less. At 255 or more the count
  // saturates, so only the low byte needs multiplying back.
  logic                     back_valid;
  demand_t                  back_dem;
  logic                     back_served;
  divisor_t                 back_divisor;
  volume_t      [Rates-1:0] back_volume;
  logic         [Rates-1:0] back_saturated;
  burst_count_t [Rates-1:0] back_low;
  back_t        [Rates-1:0] back_product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_valid <= 1'b0;
    end else begin
      back_valid <= quotient_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (quotient_valid) begin
      back_dem     <= quotient_dem;
      back_served  <= quotient_served;
      back_divisor <= quotient_divisor;
      for (int unsigned i = 0; i < Rates; i++) begin
        back_volume[i]    <= volume_t'(quotient_rate[i]) << RateShift;
        back_saturated[i] <= (quotient[i] >= quotient_t'(MaxBursts));
        back_low[i]       <= burst_count_t'(quotient[i]);
        back_product[i]   <= back_t'(burst_count_t'(quotient[i])) * back_t'(quotient_divisor);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder
  // ---------------------------------------------------------------------------
  logic                     rest_valid;
  demand_t                  rest_dem;
  logic                     rest_served;
  divisor_t                 rest_divisor;
  logic         [Rates-1:0] rest_saturated;
  burst_count_t [Rates-1:0] rest_low;
  volume_t      [Rates-1:0] remainder;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest_valid <= 1'b0;
    end else begin
      rest_valid <= back_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (back_valid) begin
      rest_dem       <= back_dem;
      rest_served    <= back_served;
      rest_divisor   <= back_divisor;
      rest_saturated <= back_saturated;
      rest_low       <= back_low;
      for (int unsigned i = 0; i < Rates; i++) begin
        remainder[i] <= back_volume[i] - volume_t'(back_product[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ceiling
  // ---------------------------------------------------------------------------
  logic         [Rates-1:0]                over;
  logic         [Rates-1:0]                inexact;
  logic         [Rates-1:0][BurstCountW:0] total;
  burst_count_t [Rates-1:0]                bursts;
  demand_t                                 record;

  always_comb begin
    for (int unsigned i = 0; i < Rates; i++) begin
      over[i] = (remainder[i] >= volume_t'(rest_divisor));
      inexact[i] = over[i] ? (remainder[i] != volume_t'(rest_divisor)) : (remainder[i] != '0);
      total[i] = {1'b0, rest_low[i]} + (BurstCountW + 1)'(over[i]) + (BurstCountW + 1)'(inexact[i]);
      if (!rest_served) begin
        bursts[i] = '0;
      end else if (rest_saturated[i] || total[i][BurstCountW]) begin
        bursts[i] = MaxBursts;
      end else begin
        bursts[i] = total[i][BurstCountW-1:0];
      end
    end

    record        = rest_dem;
    record.n_cra  = bursts[0];
    record.n_rbdc = bursts[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= rest_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rest_valid) begin
      out_dem <= record;
    end
  end

endmodule
