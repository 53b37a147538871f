// =============================================================================
// oc_demod_pkg.sv : burst demodulator shared types and constants
// =============================================================================

package oc_demod_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned Carriers        = 64;
  localparam int unsigned CarrierW        = 6;
  localparam int unsigned ClassW          = 3;
  localparam int unsigned MaxClass        = 5;
  localparam int unsigned SfW             = 24;
  localparam int unsigned SfTagW          = 8;
  localparam int unsigned SymbolW         = 19;
  localparam int unsigned OffsetW         = 10;
  localparam int unsigned SlotW           = 9;
  localparam int unsigned SlotsPerSf      = 320;
  localparam int unsigned TableSlots      = 4096;
  localparam int unsigned TableAddrW      = 12;
  localparam int unsigned ListSuperframes = 18;
  localparam int unsigned TidW            = 13;
  localparam int unsigned StartW          = 9;
  localparam int unsigned ModcodW         = 4;
  localparam int unsigned Modcods         = 16;
  localparam int unsigned EpochW          = 8;
  localparam int unsigned StatusW         = 3;
  localparam int unsigned ModulationW     = 2;

  // Samples and rings
  localparam int unsigned SampleW         = 12;
  localparam int unsigned BeatW           = 4 * SampleW;
  localparam int unsigned TuserW          = CarrierW + SfTagW + SymbolW;
  localparam int unsigned RingDepth       = 128;
  localparam int unsigned RingAddrW       = 7;
  localparam int unsigned CountW          = 16;

  // Window and burst layout
  localparam int unsigned WindowW         = 4;
  localparam int unsigned WindowMax       = 8;
  localparam int unsigned UwSymbols       = 64;
  localparam int unsigned Segments        = 4;
  localparam int unsigned SegmentSymbols  = 16;
  localparam int unsigned Candidates      = 4 * WindowMax + 1;
  localparam int unsigned BurstStart      = 16;
  localparam int unsigned BurstSymbols    = 960;
  localparam int unsigned PilotBlocks     = 14;
  localparam int unsigned BlockSymbols    = 64;
  localparam int unsigned PilotSymbols    = 8;
  localparam int unsigned DataPerBlock    = 56;
  localparam int unsigned DataSymbols     = 784;
  localparam int unsigned DataW           = 10;

  // Estimates and fixed point
  localparam int unsigned ThresholdW      = 10;
  localparam int unsigned ShiftW          = 4;
  localparam int unsigned Db16W           = 12;
  localparam int unsigned TimingW         = 10;
  localparam int unsigned AngleW          = 16;
  localparam int unsigned PhaseW          = 20;
  localparam int unsigned FreqW           = 18;
  localparam int unsigned T0W             = 11;
  localparam int unsigned GainW           = 16;
  localparam int unsigned GainShiftW      = 5;
  localparam int unsigned SymbolValueW    = 12;
  localparam int unsigned LlrW            = 8;
  localparam int unsigned LlrShiftW       = 5;
  localparam int unsigned RadiusW         = 10;

  // Output
  localparam int unsigned OutDepth        = 512;
  localparam int unsigned ReportDepth     = 64;
  localparam int unsigned GroupBeats      = 3;

  // Register file
  localparam int unsigned AxiAddrW        = 12;
  localparam int unsigned AxiDataW        = 32;
  localparam logic [31:0] DemodId         = 32'h4F43_4444;
  localparam int unsigned Counters        = 14;

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  typedef enum logic [StatusW-1:0] {
    StatusOk      = 3'd0,
    StatusMissed  = 3'd1,
    StatusLate    = 3'd2,
    StatusGap     = 3'd3,
    StatusOverrun = 3'd4,
    StatusNoEpoch = 3'd5
  } status_e;

  typedef enum logic [1:0] {
    ModQpsk   = 2'd0,
    Mod8psk   = 2'd1,
    Mod16apsk = 2'd2,
    ModSpare  = 2'd3
  } modulation_e;

  typedef enum logic [1:0] {
    KindHeader   = 2'd0,
    KindEstimate = 2'd1,
    KindLlr      = 2'd2,
    KindTrailer  = 2'd3
  } beat_kind_e;

  // Counter numbers, word n at 0x080 + 4 n
  typedef enum int unsigned {
    CountBursts         = 0,
    CountDetected       = 1,
    CountMissed         = 2,
    CountLate           = 3,
    CountGap            = 4,
    CountOverrun        = 5,
    CountNoEpoch        = 6,
    CountBurstsDropped  = 7,
    CountLlrDropped     = 8,
    CountReportsDropped = 9,
    CountBadBeats       = 10,
    CountListErrors     = 11,
    CountBankRefused    = 12,
    CountLists          = 13
  } counter_e;

  // Interrupt causes
  typedef enum int unsigned {
    IrqMissed      = 0,
    IrqLate        = 1,
    IrqGap         = 2,
    IrqOverrun     = 3,
    IrqNoEpoch     = 4,
    IrqDrop        = 5,
    IrqBadBeat     = 6,
    IrqListError   = 7,
    IrqBankRefused = 8
  } irq_e;
  localparam int unsigned IrqCauses = 9;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ModulationW-1:0]   modulation;
    logic [LlrShiftW-1:0]     shift;
    logic [RadiusW-1:0]       r1;
    logic [RadiusW-1:0]       r2;
  } modcod_entry_t;

  typedef struct packed {
    logic [WindowW-1:0]    window;
    logic [ThresholdW-1:0] threshold;
    logic [ShiftW-1:0]     kp;
    logic [ShiftW-1:0]     ki;
    logic [15:0]           pilot;
    logic [127:0]          uw;
  } config_t;

  // One burst as looked up, carried with its window and into the output
  typedef struct packed {
    logic [TidW-1:0]     tid;
    logic [SfW-1:0]      sf;
    logic [StartW-1:0]   start;
    logic [ModcodW-1:0]  modcod;
    logic [EpochW-1:0]   epoch;
    logic [ClassW-1:0]   class_id;
    logic                bank;
    logic [StatusW-1:0]  status;
  } burst_t;

  // UW estimates of one burst, written by the UW engine
  typedef struct packed {
    logic                      detected;
    logic signed [Db16W-1:0]   metric;
    logic signed [TimingW-1:0] timing;
    logic signed [AngleW-1:0]  freq;
    logic [PhaseW-1:0]         phase64;
    logic [T0W-1:0]            t0;
    logic [GainW-1:0]          gain;
    logic [GainShiftW-1:0]     gain_shift;
    logic [WindowW-1:0]        window;
  } estimate_t;

  // ---------------------------------------------------------------------------
  // Beat packing
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] pack_header(input burst_t burst);
    logic [63:0] beat;
    beat        = '0;
    beat[63:62] = KindHeader;
    beat[61:59] = burst.status;
    beat[58:46] = burst.tid;
    beat[45:22] = burst.sf;
    beat[21:13] = burst.start;
    beat[12:9]  = burst.modcod;
    beat[8:1]   = burst.epoch;
    return beat;
  endfunction

  function automatic logic [63:0] pack_estimate(input logic [ClassW-1:0] class_id,
                                                input estimate_t estimate,
                                                input logic searched);
    logic [63:0] beat;
    beat        = '0;
    beat[63:62] = KindEstimate;
    beat[61:59] = class_id;
    if (searched) begin
      beat[58:47] = estimate.metric;
      beat[46:37] = estimate.timing;
      beat[36:21] = estimate.freq;
      beat[20:5]  = estimate.phase64[PhaseW-1-:16];
    end
    return beat;
  endfunction

  function automatic logic [63:0] pack_llr(input logic [DataW-1:0] symbol,
                                           input logic [31:0] llr);
    logic [63:0] beat;
    beat        = '0;
    beat[63:62] = KindLlr;
    beat[41:32] = symbol;
    beat[31:0]  = llr;
    return beat;
  endfunction

  function automatic logic [63:0] pack_trailer(input logic [StatusW-1:0] status,
                                               input logic signed [Db16W-1:0] esn0,
                                               input logic [DataW-1:0] dropped,
                                               input logic [DataW-1:0] written);
    logic [63:0] beat;
    beat        = '0;
    beat[63:62] = KindTrailer;
    beat[61:59] = status;
    beat[58:47] = (status == StatusOk) ? esn0 : '0;
    beat[46:37] = dropped;
    beat[36:27] = written;
    return beat;
  endfunction

  function automatic logic [63:0] pack_report(input logic [TidW-1:0] tid,
                                              input logic [ClassW-1:0] class_id,
                                              input logic signed [Db16W-1:0] esn0);
    logic [63:0] beat;
    beat        = '0;
    beat[63:60] = 4'd3;
    beat[44:32] = tid;
    beat[18:16] = class_id;
    beat[11:0]  = esn0;
    return beat;
  endfunction

  // Slots of a class in one superframe
  function automatic logic [SlotW-1:0] class_slots(input logic [ClassW-1:0] class_id);
    return SlotW'(SlotsPerSf >> class_id);
  endfunction

  // ---------------------------------------------------------------------------
  // Carrier picks
  // ---------------------------------------------------------------------------
  // Lowest carrier of a set, one-hot, from a prefix of ORs
  function automatic logic [Carriers-1:0] lowest_carrier(input logic [Carriers-1:0] carriers);
    logic [Carriers-1:0] below;
    below = carriers;
    for (int distance = 1; distance < Carriers; distance = distance * 2) begin
      below = below | (below << distance);
    end
    return carriers & ~(below << 1);
  endfunction

  function automatic logic [CarrierW-1:0] carrier_index(input logic [Carriers-1:0] one_hot);
    logic [CarrierW-1:0] index;
    index = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (one_hot[c]) begin
        index = index | CarrierW'(c);
      end
    end
    return index;
  endfunction

endpackage
