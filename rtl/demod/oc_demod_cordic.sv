// =============================================================================
// oc_demod_cordic.sv : pipelined vectoring CORDIC
// =============================================================================

module oc_demod_cordic #(
    parameter int unsigned InW       = 16,
    parameter bit          Normalize = 1'b0,
    parameter int unsigned TagW      = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [ InW-1:0] in_x,
    input  logic signed [ InW-1:0] in_y,
    input  logic        [TagW-1:0] in_tag,
    output logic                   out_valid,
    output logic signed [    15:0] out_angle,
    output logic        [    18:0] out_magnitude,
    output logic        [     5:0] out_shift,
    output logic        [TagW-1:0] out_tag
);

  localparam int unsigned Iterations = 14;
  localparam int unsigned WorkW = 19;
  localparam int unsigned AngleW = 16;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned CoreW = 16;

  typedef logic signed [WorkW-1:0] work_t;
  typedef logic [AngleW-1:0] angle_t;
  typedef logic [ShiftW-1:0] shift_t;

  // Arctangent table, round(2^16 atan(2^-i) / (2 pi))
  localparam angle_t Atan[Iterations] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  logic                    start_valid;
  logic signed [CoreW-1:0] start_x;
  logic signed [CoreW-1:0] start_y;
  logic        [ TagW-1:0] start_tag;
  shift_t                  start_shift;

  if (Normalize) begin : g_normalize
    typedef logic [InW-1:0] magnitude_t;

    logic                   span_valid;
    logic signed [ InW-1:0] span_x;
    logic signed [ InW-1:0] span_y;
    logic        [TagW-1:0] span_tag;
    magnitude_t             span_bits;
    logic                   shift_valid;
    logic signed [ InW-1:0] shift_x;
    logic signed [ InW-1:0] shift_y;
    logic        [TagW-1:0] shift_tag;
    shift_t                 shift_amount;
    shift_t                 span_length;
    magnitude_t             x_magnitude;
    magnitude_t             y_magnitude;

    // bitlen(max(|x|, |y|)) is bitlen(|x| | |y|)
    assign x_magnitude = in_x[InW-1] ? magnitude_t'(-in_x) : magnitude_t'(in_x);
    assign y_magnitude = in_y[InW-1] ? magnitude_t'(-in_y) : magnitude_t'(in_y);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        span_valid  <= 1'b0;
        shift_valid <= 1'b0;
      end else begin
        span_valid  <= in_valid;
        shift_valid <= span_valid;
      end
    end

    always_ff @(posedge clk) begin
      span_x    <= in_x;
      span_y    <= in_y;
      span_tag  <= in_tag;
      span_bits <= x_magnitude | y_magnitude;
    end

    always_comb begin
      span_length = '0;
      for (int unsigned bit_index = 0; bit_index < InW; bit_index++) begin
        if (span_bits[bit_index]) begin
          span_length = shift_t'(bit_index + 1);
        end
      end
    end

    always_ff @(posedge clk) begin
      shift_x      <= span_x;
      shift_y      <= span_y;
      shift_tag    <= span_tag;
      shift_amount <= (span_length > shift_t'(CoreW - 1)) ? span_length - shift_t'(CoreW - 1) : '0;
    end

    // The shifted values fit 16 bits, since their bit length is at most 15
    assign start_valid = shift_valid;
    assign start_x     = CoreW'(shift_x >>> shift_amount);
    assign start_y     = CoreW'(shift_y >>> shift_amount);
    assign start_tag   = shift_tag;
    assign start_shift = shift_amount;
  end else begin : g_direct
    assign start_valid = in_valid;
    assign start_x     = CoreW'(in_x);
    assign start_y     = CoreW'(in_y);
    assign start_tag   = in_tag;
    assign start_shift = '0;
  end

  // ---------------------------------------------------------------------------
  // Half-plane fold
  // ---------------------------------------------------------------------------
  logic              stage_valid[Iterations+1];
  work_t             stage_x    [Iterations+1];
  work_t             stage_y    [Iterations+1];
  angle_t            stage_z    [Iterations+1];
  shift_t            stage_shift[Iterations+1];
  logic   [TagW-1:0] stage_tag  [Iterations+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (start_x[CoreW-1]) begin
      stage_x[0] <= -WorkW'(start_x);
      stage_y[0] <= -WorkW'(start_y);
      stage_z[0] <= 16'd32768;
    end else begin
      stage_x[0] <= WorkW'(start_x);
      stage_y[0] <= WorkW'(start_y);
      stage_z[0] <= '0;
    end
    stage_shift[0] <= start_shift;
    stage_tag[0]   <= start_tag;
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < Iterations; i++) begin : g_rotation
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[i+1] <= 1'b0;
      end else begin
        stage_valid[i+1] <= stage_valid[i];
      end
    end

    always_ff @(posedge clk) begin
      if (!stage_y[i][WorkW-1]) begin
        stage_x[i+1] <= stage_x[i] + (stage_y[i] >>> i);
        stage_y[i+1] <= stage_y[i] - (stage_x[i] >>> i);
        stage_z[i+1] <= stage_z[i] + Atan[i];
      end else begin
        stage_x[i+1] <= stage_x[i] - (stage_y[i] >>> i);
        stage_y[i+1] <= stage_y[i] + (stage_x[i] >>> i);
        stage_z[i+1] <= stage_z[i] - Atan[i];
      end
      stage_shift[i+1] <= stage_shift[i];
      stage_tag[i+1]   <= stage_tag[i];
    end
  end

  assign out_valid     = stage_valid[Iterations];
  assign out_angle     = stage_z[Iterations];
  assign out_magnitude = stage_x[Iterations];
  assign out_shift     = stage_shift[Iterations];
  assign out_tag       = stage_tag[Iterations];

endmodule
