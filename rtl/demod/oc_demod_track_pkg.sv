// =============================================================================
// oc_demod_track_pkg.sv : symbol pipeline types and constants
// =============================================================================

package oc_demod_track_pkg;
  import oc_demod_pkg::*;

  // ---------------------------------------------------------------------------
  // Burst steps
  // ---------------------------------------------------------------------------
  // Steps 62 and 63 only load the first two beats of symbol 64
  localparam int unsigned StepW = 10;
  localparam int unsigned FirstStep = 62;
  localparam int unsigned EndStep = 960;
  localparam int unsigned LastPilotStep = 903;
  localparam int unsigned FirstReadSkew = 47;
  localparam int unsigned FullnessW = 8;

  // Pilot sums. A block adds at most 2^31 to the sum of squares. Each square
  // is split into a low part below 2^17 and a high part in units of 2^16
  // (at least -1), and the parts are summed apart.
  localparam int unsigned PilotSumW = 17;
  localparam int unsigned OperandHalfW = AngleW / 2;
  localparam int unsigned SquareSplitW = 2 * OperandHalfW;
  localparam int unsigned SquareLowW = 22;
  localparam int unsigned SquareHighW = 19;
  localparam int unsigned SquareSumW = SquareSplitW + SquareHighW;
  localparam int unsigned PowerSumW = 30;

  // Interpolator
  localparam int unsigned TapW = 10;
  localparam int unsigned InterpW = 13;
  localparam int unsigned TrigW = 12;

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SlotStep     = 2'd0,
    SlotHeader   = 2'd1,
    SlotEstimate = 2'd2,
    SlotTrailer  = 2'd3
  } slot_e;

  typedef enum logic [1:0] {
    CarrierIdle  = 2'd0,
    CarrierRun   = 2'd1,
    CarrierDrain = 2'd2
  } carrier_state_e;

  // Burst constants kept beside the held beats
  typedef struct packed {
    logic [3:0]            fraction;
    logic                  odd;
    logic [GainW-1:0]      gain;
    logic [GainShiftW-1:0] gain_shift;
    logic                  bank;
    logic [ModcodW-1:0]    modcod;
    logic [TidW-1:0]       tid;
    logic [ClassW-1:0]     class_id;
  } burst_const_t;

  // Of the older beat only its second sample is ever used
  typedef struct packed {
    burst_const_t       burst;
    logic [BeatW-1:0]   newer;
    logic [BeatW/2-1:0] older;
  } beat_state_t;

  // A closed block keeps its sum, saturated to 16 bits, until the next block
  // adds its square into the squares. Their low and high weights are summed
  // apart, so that no carry runs the full width in the state write.
  typedef struct packed {
    logic signed [PilotSumW-1:0] block_i;
    logic signed [PilotSumW-1:0] block_q;
    logic [SquareLowW-1:0]       squares_low;
    logic [SquareHighW-1:0]      squares_high;
    logic [PowerSumW-1:0]        power;
  } pilot_state_t;

  // ---------------------------------------------------------------------------
  // Squares from halves
  // ---------------------------------------------------------------------------
  // A = a 2^8 + b with a signed and b unsigned, each product at most 8 by 9
  // bits, because a full 16-bit multiply does not fit a cycle:
  // A^2 = (a^2 + (a b >>> 7)) 2^16 + b^2 + (a b mod 2^7) 2^9
  typedef struct packed {
    logic [SquareSplitW-1:0]      high_high;
    logic signed [SquareSplitW:0] high_low;
    logic [SquareSplitW-1:0]      low_low;
  } square_parts_t;

  function automatic square_parts_t square_parts(input logic [AngleW-1:0] value);
    logic signed   [OperandHalfW-1:0] upper;
    logic signed   [  OperandHalfW:0] lower;
    square_parts_t                    parts;
    upper           = value[AngleW-1:OperandHalfW];
    lower           = {1'b0, value[OperandHalfW-1:0]};
    parts.high_high = SquareSplitW'(upper * upper);
    parts.high_low  = upper * lower;
    parts.low_low   = value[OperandHalfW-1:0] * value[OperandHalfW-1:0];
    return parts;
  endfunction

  // The high weight wraps at the width of its sum
  typedef struct packed {
    logic [SquareHighW-1:0] high;
    logic [SquareSplitW:0]  low;
  } square_weights_t;

  function automatic square_weights_t square_weights(input square_parts_t parts);
    logic signed     [SquareSplitW:0] middle;
    square_weights_t                  weights;
    middle = parts.high_low;
    weights.high = SquareHighW'(parts.high_high) + SquareHighW'(middle >>> (OperandHalfW - 1));
    weights.low  = (SquareSplitW + 1)'(parts.low_low)
                 + (SquareSplitW + 1)'({middle[OperandHalfW-2:0], (OperandHalfW + 1)'(0)});
    return weights;
  endfunction

  // ---------------------------------------------------------------------------
  // Step decode
  // ---------------------------------------------------------------------------
  function automatic logic step_is_pilot(input logic [StepW-1:0] step);
    return (step[StepW-1:6] != '0) && (step[5:3] == 3'd0);
  endfunction

  function automatic logic step_is_data(input logic [StepW-1:0] step);
    return (step[StepW-1:6] != '0) && (step[5:3] != 3'd0);
  endfunction

  function automatic logic step_closes_block(input logic [StepW-1:0] step);
    return step_is_pilot(step) && (step[2:0] == 3'd7);
  endfunction

  // Data symbol d = 56 m + j for step 64 + 64 m + 8 + j
  function automatic logic [DataW-1:0] step_data(input logic [StepW-1:0] step);
    logic [3:0] block;
    block = step[StepW-1:6] - 4'd1;
    return DataW'({block, 6'd0}) - DataW'({block, 3'd0}) + DataW'(step[5:0]) - DataW'(8);
  endfunction

  // Serial compare of running counts: a lies ahead of b
  function automatic logic count_ahead(input logic [CountW-1:0] a, input logic [CountW-1:0] b);
    logic [CountW-1:0] difference;
    difference = a - b;
    return (difference != '0) && !difference[CountW-1];
  endfunction

endpackage
