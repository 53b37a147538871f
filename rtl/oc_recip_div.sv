// =============================================================================
// oc_recip_div.sv : sequential divider for MODCOD reciprocals
// =============================================================================

module oc_recip_div
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_payload,

    output logic   out_valid,
    input  logic   out_ready,
    output recip_t out_recip,

    output logic busy
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PayloadScale = 25;
  localparam int unsigned DivisorW = $clog2(PayloadScale * (2 ** PayloadW));
  localparam int unsigned StepW = $clog2(RecipW + 1);

  // Every quotient bit above RecipW-1 is zero for a divisor of 25 or more.
  // The first step therefore starts from the partial remainder
  // 2^(RecipShift-RecipW).
  localparam logic [DivisorW-1:0] FirstRemainder = DivisorW'(2 ** (RecipShift - RecipW));
  localparam logic [StepW-1:0] Steps = StepW'(RecipW);

  typedef enum logic [1:0] {
    DivIdle,
    DivRun,
    DivDone
  } div_state_e;

  div_state_e                state;
  logic       [DivisorW-1:0] divisor;
  logic       [DivisorW-1:0] remainder;
  recip_t                    quotient;
  logic       [   StepW-1:0] steps_left;

  logic       [  DivisorW:0] shifted;
  logic                      fits;

  assign in_ready  = (state == DivIdle);
  assign out_valid = (state == DivDone);
  assign out_recip = quotient;
  assign busy      = (state != DivIdle);

  // ---------------------------------------------------------------------------
  // Restoring step
  // ---------------------------------------------------------------------------
  assign shifted   = {remainder, 1'b0};
  assign fits      = (shifted >= {1'b0, divisor});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= DivIdle;
      divisor    <= '0;
      remainder  <= '0;
      quotient   <= '0;
      steps_left <= '0;
    end else begin
      case (state)
        DivIdle: begin
          if (in_valid) begin
            divisor    <= DivisorW'(in_payload) * DivisorW'(PayloadScale);
            remainder  <= FirstRemainder;
            quotient   <= '0;
            steps_left <= Steps;
            state      <= (in_payload == '0) ? DivDone : DivRun;
          end
        end

        DivRun: begin
          remainder  <= fits ? DivisorW'(shifted - {1'b0, divisor}) : DivisorW'(shifted);
          quotient   <= {quotient[RecipW-2:0], fits};
          steps_left <= steps_left - 1'b1;
          if (steps_left == StepW'(1'b1)) begin
            state <= DivDone;
          end
        end

        DivDone: begin
          if (out_ready) begin
            state <= DivIdle;
          end
        end

        default: state <= DivIdle;
      endcase
    end
  end

endmodule
