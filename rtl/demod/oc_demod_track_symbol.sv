// =============================================================================
// oc_demod_track_symbol.sv : interpolation, gain, derotation and pilot sums
// =============================================================================

module oc_demod_track_symbol
  import oc_demod_pkg::*;
  import oc_demod_track_pkg::*;
  import oc_demod_nco_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                     [           15:0] pilot,
    // Request stage
    input  logic                                       read_valid,
    input  logic                     [   CarrierW-1:0] read_carrier,
    // Slot stage
    input  logic                                       slot_valid,
    input  slot_e                                      slot_kind,
    input  logic                     [   CarrierW-1:0] slot_carrier,
    input  logic                     [      StepW-1:0] slot_step,
    input  logic                     [    StatusW-1:0] slot_status,
    input  logic                                       slot_take,
    input  burst_t                                     slot_burst,
    input  estimate_t                                  slot_estimate,
    input  logic                                       slot_searched,
    // Ring beat, two cycles after the request
    input  logic                     [      BeatW-1:0] ring_data,
    // NCO
    output logic                                       nco_step,
    output logic                                       nco_load,
    output logic                     [   CarrierW-1:0] nco_carrier,
    output logic                     [     PhaseW-1:0] nco_load_phase,
    output logic signed              [     AngleW-1:0] nco_load_freq,
    output logic                     [   CarrierW-1:0] nco_read_carrier,
    input  logic                     [     PhaseW-1:0] nco_phase,
    // Es/N0 of the trailer
    output logic                     [   CarrierW-1:0] esn0_carrier,
    input  logic signed              [      Db16W-1:0] esn0_value,
    // Pilot block sums
    output logic                                       block_valid,
    output logic                     [   CarrierW-1:0] block_carrier,
    output logic signed              [     AngleW-1:0] block_i,
    output logic signed              [     AngleW-1:0] block_q,
    output logic                                       block_last,
    output logic                     [ SquareLowW-1:0] block_squares_low,
    output logic                     [SquareHighW-1:0] block_squares_high,
    output logic                     [  PowerSumW-1:0] block_power,
           oc_demod_stream_if.source                   stream
);

  localparam int unsigned Stages = 10;
  localparam int unsigned SampleProductW = SampleW + TapW;
  localparam int unsigned GainProductW = InterpW + GainW + 1;
  localparam int unsigned TrigProductW = 2 * TrigW;
  localparam int unsigned SquareW = 2 * SymbolValueW;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [TapW-1:0] tap_t;
  typedef logic signed [SymbolValueW-1:0] value_t;

  typedef struct packed {
    slot_e               kind;
    logic [CarrierW-1:0] carrier;
    logic [StepW-1:0]    step;
    logic [StatusW-1:0]  status;
    burst_const_t        burst;
    logic [63:0]         beat;
    logic [PhaseW-1:0]   load_phase;
    logic [AngleW-1:0]   load_freq;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  // Cubic Lagrange taps by timing fraction, 1.0 = 256
  function automatic logic [4*TapW-1:0] taps_of(input logic [3:0] fraction);
    logic [4*TapW-1:0] taps;
    case (fraction)
      4'd0:    taps = {10'sd0, 10'sd256, 10'sd0, 10'sd0};
      4'd1:    taps = {-10'sd5, 10'sd247, 10'sd16, -10'sd3};
      4'd2:    taps = {-10'sd9, 10'sd236, 10'sd34, -10'sd5};
      4'd3:    taps = {-10'sd12, 10'sd224, 10'sd52, -10'sd8};
      4'd4:    taps = {-10'sd14, 10'sd210, 10'sd70, -10'sd10};
      4'd5:    taps = {-10'sd15, 10'sd195, 10'sd89, -10'sd12};
      4'd6:    taps = {-10'sd16, 10'sd179, 10'sd107, -10'sd14};
      4'd7:    taps = {-10'sd16, 10'sd162, 10'sd126, -10'sd15};
      4'd8:    taps = {-10'sd16, 10'sd144, 10'sd144, -10'sd16};
      4'd9:    taps = {-10'sd15, 10'sd126, 10'sd162, -10'sd16};
      4'd10:   taps = {-10'sd14, 10'sd107, 10'sd179, -10'sd16};
      4'd11:   taps = {-10'sd12, 10'sd89, 10'sd195, -10'sd15};
      4'd12:   taps = {-10'sd10, 10'sd70, 10'sd210, -10'sd14};
      4'd13:   taps = {-10'sd8, 10'sd52, 10'sd224, -10'sd12};
      4'd14:   taps = {-10'sd5, 10'sd34, 10'sd236, -10'sd9};
      default: taps = {-10'sd3, 10'sd16, 10'sd247, -10'sd5};
    endcase
    return taps;
  endfunction

  // sat_12((x + 2^(s-1)) >>> s), with the rounding taken after the shift:
  // t = floor(2x / 2^s), and the result is floor((t + 1) / 2), so that no
  // wide add comes before the shifter.
  function automatic value_t normalize(input logic signed [GainProductW-1:0] x,
                                       input logic [GainShiftW-1:0] shift);
    logic signed [GainProductW:0] t;
    value_t                       result;
    t = $signed({x, 1'b0}) >>> shift;
    if (t >= (GainProductW + 1)'(4095)) begin
      result = value_t'(12'sd2047);
    end else if (t <= -(GainProductW + 1)'(4098)) begin
      result = value_t'(-12'sd2048);
    end else begin
      result = value_t'(t[12:1] + 12'(t[0]));
    end
    return result;
  endfunction

  function automatic value_t saturate(input logic signed [33:0] value);
    value_t result;
    if (value > 34'sd2047) begin
      result = value_t'(12'sd2047);
    end else if (value < -34'sd2048) begin
      result = value_t'(-12'sd2048);
    end else begin
      result = value_t'(value);
    end
    return result;
  endfunction

  // ===========================================================================
  // Stage valid bits
  // ===========================================================================
  logic  valid_q [2:Stages];
  slot_t slot_q  [2:Stages];
  slot_t slot_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '{default: '0};
    end else begin
      valid_q[2] <= slot_valid;
      for (int stage = 3; stage <= Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Slot stage: beat state and burst constants
  // ===========================================================================
  beat_state_t                state_rdata;
  beat_state_t                state_wdata;
  logic                       state_we;
  burst_const_t               take_const;
  logic         [BeatW/2-1:0] older_q;
  logic         [  BeatW-1:0] newer_q;
  logic         [ 4*TapW-1:0] taps_q;

  oc_ram_1r1w #(
      .Depth(Carriers),
      .Width($bits(beat_state_t))
  ) u_beat_state (
      .clk  (clk),
      .re   (read_valid),
      .raddr(read_carrier),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(slot_q[2].carrier),
      .wdata(state_wdata)
  );

  always_comb begin
    take_const            = '0;
    take_const.fraction   = slot_estimate.t0[3:0];
    take_const.odd        = slot_estimate.t0[4];
    take_const.gain       = slot_estimate.gain;
    take_const.gain_shift = slot_estimate.gain_shift;
    take_const.bank       = slot_burst.bank;
    take_const.modcod     = slot_burst.modcod;
    take_const.tid        = slot_burst.tid;
    take_const.class_id   = slot_burst.class_id;

    slot_in               = '0;
    slot_in.kind          = slot_kind;
    slot_in.carrier       = slot_carrier;
    slot_in.step          = slot_step;
    slot_in.status        = slot_status;
    slot_in.burst         = slot_take ? take_const : state_rdata.burst;
    case (slot_kind)
      SlotHeader: slot_in.beat = pack_header(slot_burst);
      SlotEstimate: slot_in.beat = pack_estimate(slot_burst.class_id, slot_estimate, slot_searched);
      default: slot_in.beat = '0;
    endcase

    slot_in.load_phase = slot_estimate.phase64;
    slot_in.load_freq  = slot_estimate.freq;
  end

  always_ff @(posedge clk) begin
    slot_q[2] <= slot_in;
    older_q   <= state_rdata.older;
    newer_q   <= state_rdata.newer;
    taps_q    <= taps_of(slot_in.burst.fraction);
  end

  // ===========================================================================
  // Beat stage: taps and state write-back
  // ===========================================================================
  sample_t                          sample_i   [4];
  sample_t                          sample_q   [4];
  logic signed [SampleProductW-1:0] product_i_q[4];
  logic signed [SampleProductW-1:0] product_q_q[4];

  always_comb begin
    if (slot_q[2].burst.odd) begin
      sample_i = '{newer_q[11:0], newer_q[35:24], ring_data[11:0], ring_data[35:24]};
      sample_q = '{newer_q[23:12], newer_q[47:36], ring_data[23:12], ring_data[47:36]};
    end else begin
      sample_i = '{older_q[11:0], newer_q[11:0], newer_q[35:24], ring_data[11:0]};
      sample_q = '{older_q[23:12], newer_q[23:12], newer_q[47:36], ring_data[23:12]};
    end
  end

  // The samples are registered ahead of the taps' products, because the
  // ring's read data arrives late in the cycle.
  sample_t              sample_i_q  [4];
  sample_t              sample_q_q  [4];
  logic    [4*TapW-1:0] taps_held_q;

  always_ff @(posedge clk) begin
    sample_i_q  <= sample_i;
    sample_q_q  <= sample_q;
    taps_held_q <= taps_q;
    slot_q[3]   <= slot_q[2];
  end

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < 4; tap++) begin
      product_i_q[tap] <= sample_i_q[tap] * tap_t'(taps_held_q[(3-tap)*TapW+:TapW]);
      product_q_q[tap] <= sample_q_q[tap] * tap_t'(taps_held_q[(3-tap)*TapW+:TapW]);
    end
    slot_q[4] <= slot_q[3];
  end

  assign state_we = valid_q[2] && ((slot_q[2].kind == SlotStep) || (slot_q[2].kind == SlotHeader));

  always_comb begin
    state_wdata.burst = slot_q[2].burst;
    state_wdata.newer = ring_data;
    state_wdata.older = newer_q[BeatW-1:BeatW/2];
  end

  // ===========================================================================
  // Interpolation sum
  // ===========================================================================
  logic signed [SampleProductW-1:0] interp_sum_i;
  logic signed [SampleProductW-1:0] interp_sum_q;
  logic signed [       InterpW-1:0] interp_i_q;
  logic signed [       InterpW-1:0] interp_q_q;

  assign interp_sum_i = product_i_q[0] + product_i_q[1] + product_i_q[2] + product_i_q[3] +
                        SampleProductW'(128);
  assign interp_sum_q = product_q_q[0] + product_q_q[1] + product_q_q[2] + product_q_q[3] +
                        SampleProductW'(128);

  always_ff @(posedge clk) begin
    interp_i_q <= InterpW'(interp_sum_i >>> 8);
    interp_q_q <= InterpW'(interp_sum_q >>> 8);
    slot_q[5]  <= slot_q[4];
  end

  // ===========================================================================
  // Gain and NCO index
  // ===========================================================================
  // The carrier's phase is read a stage ahead of its step. No other item of
  // the carrier steps or loads its NCO in between, since a carrier's steps
  // are picked at least three cycles apart and the loop updates only held
  // carriers.
  logic signed [GainProductW-1:0] scaled_i_q;
  logic signed [GainProductW-1:0] scaled_q_q;
  logic        [             9:0] nco_index_q;

  assign nco_read_carrier = slot_q[5].carrier;

  always_ff @(posedge clk) begin
    scaled_i_q  <= interp_i_q * $signed({1'b0, slot_q[5].burst.gain});
    scaled_q_q  <= interp_q_q * $signed({1'b0, slot_q[5].burst.gain});
    // (P + 512) >> 10
    nco_index_q <= nco_phase[PhaseW-1:PhaseW-10] + 10'(nco_phase[PhaseW-11]);
    slot_q[6]   <= slot_q[5];
  end

  // ===========================================================================
  // Normalization and NCO table
  // ===========================================================================
  value_t                  norm_i_q;
  value_t                  norm_q_q;
  logic        [     10:0] rising;
  logic        [     10:0] falling;
  logic signed [TrigW-1:0] cosine;
  logic signed [TrigW-1:0] sine;
  logic signed [TrigW-1:0] cosine_q;
  logic signed [TrigW-1:0] sine_q;

  assign nco_step = valid_q[6] && (slot_q[6].kind == SlotStep) && (slot_q[6].step[StepW-1:6] != 0);
  assign nco_load = valid_q[6] && (slot_q[6].kind == SlotHeader);
  assign nco_carrier = slot_q[6].carrier;
  assign nco_load_phase = slot_q[6].load_phase;
  assign nco_load_freq = slot_q[6].load_freq;

  assign rising = nco_quarter({1'b0, nco_index_q[7:0]});
  assign falling = nco_quarter(9'd256 - {1'b0, nco_index_q[7:0]});

  always_comb begin
    case (nco_index_q[9:8])
      2'd0: begin
        cosine = TrigW'(falling);
        sine   = TrigW'(rising);
      end
      2'd1: begin
        cosine = -TrigW'(rising);
        sine   = TrigW'(falling);
      end
      2'd2: begin
        cosine = -TrigW'(falling);
        sine   = -TrigW'(rising);
      end
      default: begin
        cosine = TrigW'(rising);
        sine   = -TrigW'(falling);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    norm_i_q  <= normalize(scaled_i_q, slot_q[6].burst.gain_shift);
    norm_q_q  <= normalize(scaled_q_q, slot_q[6].burst.gain_shift);
    cosine_q  <= cosine;
    sine_q    <= sine;
    slot_q[7] <= slot_q[6];
  end

  // ===========================================================================
  // Derotation
  // ===========================================================================
  logic signed [TrigProductW-1:0] ic_q;
  logic signed [TrigProductW-1:0] qs_q;
  logic signed [TrigProductW-1:0] qc_q;
  logic signed [TrigProductW-1:0] is_q;
  value_t                         z_i_q;
  value_t                         z_q_q;

  always_ff @(posedge clk) begin
    ic_q      <= norm_i_q * cosine_q;
    qs_q      <= norm_q_q * sine_q;
    qc_q      <= norm_q_q * cosine_q;
    is_q      <= norm_i_q * sine_q;
    slot_q[8] <= slot_q[7];
  end

  always_ff @(posedge clk) begin
    z_i_q     <= saturate((34'(ic_q) + 34'(qs_q) + 34'sd1024) >>> 11);
    z_q_q     <= saturate((34'(qc_q) - 34'(is_q) + 34'sd1024) >>> 11);
    slot_q[9] <= slot_q[8];
  end

  // ===========================================================================
  // Pilot products and output item
  // ===========================================================================
  pilot_state_t                       sums_rdata;
  pilot_state_t                       sums_wdata;
  logic                               sums_we;
  logic                               pilot_i_negative;
  logic                               pilot_q_negative;
  logic signed     [SymbolValueW+1:0] real_part;
  logic signed     [SymbolValueW+1:0] imag_part;
  logic signed     [SymbolValueW+1:0] real_part_q;
  logic signed     [SymbolValueW+1:0] imag_part_q;
  logic signed     [     SquareW-1:0] square_i;
  logic signed     [     SquareW-1:0] square_q;
  logic            [     SquareW-1:0] square_i_q;
  logic            [     SquareW-1:0] square_q_q;
  pilot_state_t                       sums_q;
  square_parts_t                      closed_i_q;
  square_parts_t                      closed_q_q;
  square_weights_t                    closed_weights_i;
  square_weights_t                    closed_weights_q;
  logic            [  SquareLowW-1:0] closed_low;
  logic            [ SquareHighW-1:0] closed_high;

  oc_ram_1r1w #(
      .Depth(Carriers),
      .Width($bits(pilot_state_t))
  ) u_pilot_state (
      .clk  (clk),
      .re   (valid_q[8] && step_is_pilot(slot_q[8].step) && (slot_q[8].kind == SlotStep)),
      .raddr(slot_q[8].carrier),
      .rdata(sums_rdata),
      .we   (sums_we),
      .waddr(slot_q[Stages].carrier),
      .wdata(sums_wdata)
  );

  assign pilot_i_negative = pilot[2*slot_q[9].step[2:0]];
  assign pilot_q_negative = pilot[2*slot_q[9].step[2:0]+1];

  assign square_i = z_i_q * z_i_q;
  assign square_q = z_q_q * z_q_q;

  // z conj(p) for p = (+-1) + j (+-1)
  always_comb begin
    logic signed [SymbolValueW+1:0] part_i;
    logic signed [SymbolValueW+1:0] part_q;
    part_i = pilot_i_negative ? -(SymbolValueW + 2)'(z_i_q) : (SymbolValueW + 2)'(z_i_q);
    part_q = pilot_q_negative ? -(SymbolValueW + 2)'(z_q_q) : (SymbolValueW + 2)'(z_q_q);
    real_part = part_i + part_q;
    imag_part = (pilot_i_negative ? -(SymbolValueW + 2)'(z_q_q) : (SymbolValueW + 2)'(z_q_q)) -
                (pilot_q_negative ? -(SymbolValueW + 2)'(z_i_q) : (SymbolValueW + 2)'(z_i_q));
  end

  always_ff @(posedge clk) begin
    real_part_q    <= real_part;
    imag_part_q    <= imag_part;
    square_i_q     <= square_i;
    square_q_q     <= square_q;
    sums_q         <= sums_rdata;
    slot_q[Stages] <= slot_q[9];
  end

  // Squares of the closed block's sums, read back at the next block's first
  // pilot. They are taken from halves, because the RAM's read data arrives
  // late in the cycle.
  always_ff @(posedge clk) begin
    closed_i_q <= square_parts(AngleW'(sums_rdata.block_i));
    closed_q_q <= square_parts(AngleW'(sums_rdata.block_q));
  end

  assign esn0_carrier = slot_q[9].carrier;

  // Items leave from registers, one per cycle
  logic item_valid;

  always_comb begin
    item_valid = 1'b0;
    case (slot_q[9].kind)
      SlotStep: item_valid = step_is_data(slot_q[9].step);
      default:  item_valid = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream.valid <= 1'b0;
    end else begin
      stream.valid <= valid_q[9] && item_valid;
    end
  end

  always_ff @(posedge clk) begin
    stream.carrier  <= slot_q[9].carrier;
    stream.symbol_i <= z_i_q;
    stream.symbol_q <= z_q_q;
    stream.symbol   <= step_data(slot_q[9].step);
    stream.bank     <= slot_q[9].burst.bank;
    stream.modcod   <= slot_q[9].burst.modcod;
    stream.tid      <= slot_q[9].burst.tid;
    stream.class_id <= slot_q[9].burst.class_id;
    stream.status   <= slot_q[9].status;
    stream.esn0     <= (slot_q[9].status == StatusOk) ? esn0_value : '0;
    case (slot_q[9].kind)
      SlotHeader: begin
        stream.kind <= KindHeader;
        stream.beat <= slot_q[9].beat;
      end
      SlotEstimate: begin
        stream.kind <= KindEstimate;
        stream.beat <= slot_q[9].beat;
      end
      SlotTrailer: begin
        stream.kind <= KindTrailer;
        stream.beat <= pack_trailer(slot_q[9].status, esn0_value, '0, '0);
      end
      default: begin
        stream.kind <= KindLlr;
        stream.beat <= '0;
      end
    endcase
  end

  // ===========================================================================
  // Pilot sums
  // ===========================================================================
  logic                        pilot_step;
  logic                        block_first;
  logic                        burst_first;
  logic                        block_close;
  logic                        block_final;
  logic signed [PilotSumW-1:0] next_block_i;
  logic signed [PilotSumW-1:0] next_block_q;

  // The step is decoded a stage ahead, because the decode would otherwise
  // lead the squares' carry chain into the state write
  always_ff @(posedge clk) begin
    pilot_step  <= (slot_q[9].kind == SlotStep) && step_is_pilot(slot_q[9].step);
    burst_first <= slot_q[9].step == StepW'(BlockSymbols);
    block_first <= slot_q[9].step[2:0] == 3'd0;
    block_close <= step_closes_block(slot_q[9].step);
    block_final <= slot_q[9].step == StepW'(LastPilotStep);
  end

  assign sums_we = valid_q[Stages] && pilot_step;

  assign next_block_i = (block_first ? '0 : sums_q.block_i) + PilotSumW'(real_part_q);
  assign next_block_q = (block_first ? '0 : sums_q.block_q) + PilotSumW'(imag_part_q);
  assign closed_weights_i = square_weights(closed_i_q);
  assign closed_weights_q = square_weights(closed_q_q);
  assign closed_low = SquareLowW'(closed_weights_i.low) + SquareLowW'(closed_weights_q.low);
  assign closed_high = closed_weights_i.high + closed_weights_q.high;

  always_comb begin
    sums_wdata.block_i = block_close ? PilotSumW'(block_i) : next_block_i;
    sums_wdata.block_q = block_close ? PilotSumW'(block_q) : next_block_q;
    sums_wdata.squares_low  = burst_first ? '0 :
                              sums_q.squares_low + (block_first ? closed_low : '0);
    sums_wdata.squares_high = burst_first ? '0 :
                              sums_q.squares_high + (block_first ? closed_high : '0);
    sums_wdata.power   = (burst_first ? '0 : sums_q.power) + PowerSumW'(square_i_q) +
                         PowerSumW'(square_q_q);
  end

  // The loop CORDIC and the squares take 16 bits; only +32768 can exceed them
  assign block_valid = sums_we && block_close;
  assign block_carrier = slot_q[Stages].carrier;
  assign block_i = (next_block_i > PilotSumW'(32767)) ? 16'sd32767 : AngleW'(next_block_i);
  assign block_q = (next_block_q > PilotSumW'(32767)) ? 16'sd32767 : AngleW'(next_block_q);
  assign block_last = block_final;
  assign block_squares_low = sums_wdata.squares_low;
  assign block_squares_high = sums_wdata.squares_high;
  assign block_power = sums_wdata.power;

endmodule
