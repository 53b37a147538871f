// =============================================================================
// oc_demod_log2db.sv : power to 1/16 dB by leading one and table
// =============================================================================

module oc_demod_log2db
  import oc_demod_tables_pkg::*;
#(
    parameter int unsigned InW  = 40,
    parameter int unsigned TagW = 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic [ InW-1:0] in_value,
    input  logic [TagW-1:0] in_tag,
    output logic            out_valid,
    output logic [    11:0] out_db,
    output logic            out_zero,
    output logic [TagW-1:0] out_tag
);

  localparam int unsigned ExponentW = $clog2(InW);
  localparam int unsigned MantissaW = 6;
  localparam int unsigned DbW = 12;
  localparam int unsigned ScaledW = ExponentW + 12;

  // 10 log10(2) in 1/16 dB is 3083 / 64
  localparam logic [ScaledW-1:0] DbPerOctave = ScaledW'(3083);

  typedef logic [ExponentW-1:0] exponent_t;

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  logic                 lead_valid;
  logic      [ InW-1:0] lead_value;
  logic      [TagW-1:0] lead_tag;
  logic                 lead_zero;
  exponent_t            lead_exponent;
  exponent_t            exponent;

  always_comb begin
    exponent = '0;
    for (int unsigned bit_index = 0; bit_index < InW; bit_index++) begin
      if (in_value[bit_index]) begin
        exponent = exponent_t'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    lead_value    <= in_value;
    lead_tag      <= in_tag;
    lead_zero     <= (in_value == '0);
    lead_exponent <= exponent;
  end

  // ---------------------------------------------------------------------------
  // Mantissa and octaves
  // ---------------------------------------------------------------------------
  logic                 part_valid;
  logic [     TagW-1:0] part_tag;
  logic                 part_zero;
  logic [MantissaW-1:0] part_mantissa;
  logic [      DbW-1:0] part_octaves;

  always_ff @(posedge clk) begin
    part_tag      <= lead_tag;
    part_zero     <= lead_zero;
    // Six bits below the leading one, zero filled when it sits low
    part_mantissa <= MantissaW'({lead_value, MantissaW'(0)} >> lead_exponent);
    part_octaves  <= DbW'((ScaledW'(lead_exponent) * DbPerOctave) >> 6);
  end

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_tag  <= part_tag;
    out_zero <= part_zero;
    out_db   <= part_zero ? '0 : part_octaves + DbW'(log_table(part_mantissa));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_valid <= 1'b0;
      part_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      lead_valid <= in_valid;
      part_valid <= lead_valid;
      out_valid  <= part_valid;
    end
  end

endmodule
