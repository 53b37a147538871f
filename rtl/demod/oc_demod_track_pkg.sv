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

  // Pilot sums. Every block adds at most 2^31 to the sum of squares.
  localparam int unsigned PilotSumW = 17;
  localparam int unsigned BlockSquareW = 32;
  localparam int unsigned SquareSumW = 35;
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
  // adds its square into squares
  typedef struct packed {
    logic signed [PilotSumW-1:0] block_i;
    logic signed [PilotSumW-1:0] block_q;
    logic [SquareSumW-1:0]       squares;
    logic [PowerSumW-1:0]        power;
  } pilot_state_t;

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
