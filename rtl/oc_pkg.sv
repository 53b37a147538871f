// =============================================================================
// oc_pkg.sv : shared widths, types, opcodes and record layouts
// =============================================================================

package oc_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NumTerminals = 8192;
  localparam int unsigned NumCarriers  = 64;
  localparam int unsigned NumClasses   = 6;
  localparam int unsigned NumModcods   = 16;
  localparam int unsigned NumGroups    = 32;
  localparam int unsigned NumUnits     = 320;
  localparam int unsigned NumSlots     = 4096;
  localparam int unsigned NumBanks     = 2;

  localparam int unsigned TidW        = 13;
  localparam int unsigned CarrierW    = 6;
  localparam int unsigned ClassW      = 3;
  localparam int unsigned ModcodW     = 4;
  localparam int unsigned GroupW      = 5;
  localparam int unsigned UnitW       = 9;
  localparam int unsigned SlotW       = 12;
  localparam int unsigned SlotCountW  = 13;
  localparam int unsigned SfW         = 24;
  localparam int unsigned EpochW      = 8;
  localparam int unsigned Esn0W       = 12;
  localparam int unsigned PayloadW    = 12;
  localparam int unsigned RecipW      = 18;
  localparam int unsigned RecipShift  = 22;
  localparam int unsigned RateW       = 16;
  localparam int unsigned VbdcW       = 24;
  // One VBDC message can clip a full backlog plus a full message when the
  // limit is lowered to 0, which is 2^25 - 2 bytes
  localparam int unsigned VbdcClipW   = VbdcW + 1;
  localparam int unsigned BurstCountW = 8;
  localparam int unsigned WeightW     = 8;
  localparam int unsigned LeadW       = 7;
  localparam int unsigned DeadlineW   = 24;
  localparam int unsigned MarginW     = 8;
  localparam int unsigned HystW       = 4;
  localparam int unsigned ShiftW      = 3;
  localparam int unsigned TimeoutW    = 8;
  localparam int unsigned CountW      = 32;
  localparam int unsigned TagW        = 8;
  localparam int unsigned RowW        = 12;

  localparam int unsigned AxiAddrW    = 12;
  localparam int unsigned AxiDataW    = 32;
  localparam int unsigned IngestW     = 64;
  localparam int unsigned PlanW       = 128;
  localparam int unsigned ListW       = 64;

  localparam int unsigned CmdDepth    = 16;

  typedef logic [TidW-1:0]        tid_t;
  typedef logic [CarrierW-1:0]    carrier_t;
  typedef logic [ClassW-1:0]      class_t;
  typedef logic [ModcodW-1:0]     modcod_t;
  typedef logic [GroupW-1:0]      group_t;
  typedef logic [UnitW-1:0]       unit_t;
  typedef logic [SlotW-1:0]       slot_t;
  typedef logic [SlotCountW-1:0]  slot_count_t;
  typedef logic [SfW-1:0]         sf_t;
  typedef logic [EpochW-1:0]      epoch_t;
  typedef logic signed [Esn0W-1:0] esn0_t;
  typedef logic [PayloadW-1:0]    payload_t;
  typedef logic [RecipW-1:0]      recip_t;
  typedef logic [RateW-1:0]       rate_t;
  typedef logic [VbdcW-1:0]       vbdc_t;
  typedef logic [VbdcClipW-1:0]   vbdc_clip_t;
  typedef logic [BurstCountW-1:0] burst_count_t;
  typedef logic [RowW-1:0]        row_t;
  typedef logic [NumClasses-1:0]  class_mask_t;

  // ---------------------------------------------------------------------------
  // Class offsets
  // ---------------------------------------------------------------------------
  // 10*log10(2^k) dB in 1/16 dB, rounded to nearest
  localparam logic [Esn0W-1:0] ClassOffsetQ4[NumClasses] = '{
    12'd0,
    12'd48,
    12'd96,
    12'd144,
    12'd193,
    12'd241
  };

  // ---------------------------------------------------------------------------
  // Burst categories
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CatCra  = 2'd0,
    CatRbdc = 2'd1,
    CatVbdc = 2'd2,
    CatFca  = 2'd3
  } category_e;

  // ---------------------------------------------------------------------------
  // Commands and result codes
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OpNop          = 4'h0,
    OpStageCarrier = 4'h1,
    OpStageModcod  = 4'h2,
    OpStageGroup   = 4'h3,
    OpCommit       = 4'h4,
    OpLogon        = 4'h5,
    OpLogoff       = 4'h6
  } opcode_e;

  typedef enum logic [3:0] {
    RcOk            = 4'h0,
    RcCommitLate    = 4'h1,
    RcCommitPending = 4'h2,
    RcCapacity      = 4'h3,
    RcRange         = 4'h4,
    RcTidBusy       = 4'h5,
    RcTidAbsent     = 4'h6,
    RcBadOpcode     = 4'h7
  } result_e;

  typedef struct packed {
    logic [TagW-1:0] tag;
    opcode_e         opcode;
    logic [31:0]     arg0;
    logic [31:0]     arg1;
  } command_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    opcode_e         opcode;
    result_e         code;
  } response_t;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam logic [AxiAddrW-1:0] RegId            = 12'h000;
  localparam logic [AxiAddrW-1:0] RegStatus        = 12'h004;
  localparam logic [AxiAddrW-1:0] RegIrqStatus     = 12'h008;
  localparam logic [AxiAddrW-1:0] RegIrqEnable     = 12'h00C;
  localparam logic [AxiAddrW-1:0] RegCmdArg0       = 12'h010;
  localparam logic [AxiAddrW-1:0] RegCmdArg1       = 12'h014;
  localparam logic [AxiAddrW-1:0] RegCmdPush       = 12'h018;
  localparam logic [AxiAddrW-1:0] RegCmdFree       = 12'h01C;
  localparam logic [AxiAddrW-1:0] RegResp          = 12'h020;
  localparam logic [AxiAddrW-1:0] RegRespCount     = 12'h024;
  localparam logic [AxiAddrW-1:0] RegLead          = 12'h030;
  localparam logic [AxiAddrW-1:0] RegMinLead       = 12'h034;
  localparam logic [AxiAddrW-1:0] RegDeadline      = 12'h038;
  localparam logic [AxiAddrW-1:0] RegMcsConfig     = 12'h03C;
  localparam logic [AxiAddrW-1:0] RegEsn0Init      = 12'h040;
  localparam logic [AxiAddrW-1:0] RegRbdcTimeout   = 12'h044;
  localparam logic [AxiAddrW-1:0] RegFcaMax        = 12'h048;
  localparam logic [AxiAddrW-1:0] RegVbdcLimit     = 12'h04C;
  localparam logic [AxiAddrW-1:0] RegCurrentSf     = 12'h050;
  localparam logic [AxiAddrW-1:0] RegNextTarget    = 12'h054;
  localparam logic [AxiAddrW-1:0] RegEpoch         = 12'h058;
  localparam logic [AxiAddrW-1:0] RegCommitSf      = 12'h05C;
  localparam logic [AxiAddrW-1:0] RegCntBase       = 12'h080;

  localparam logic [31:0] IdValue = 32'h4F43_4254;

  // Counter index; address is RegCntBase + 4 * index
  typedef enum logic [4:0] {
    CntPlansDone       = 5'd0,
    CntPlansCraOnly    = 5'd1,
    CntPlansSkipped    = 5'd2,
    CntPlansDropped    = 5'd3,
    CntTimeFaults      = 5'd4,
    CntIngestDropped   = 5'd5,
    CntVbdcClipped     = 5'd6,
    CntVbdcDiscarded   = 5'd7,
    CntNoUsableClass   = 5'd8,
    CntUnplacedCra     = 5'd9,
    CntUnplacedRbdc    = 5'd10,
    CntUnplacedVbdc    = 5'd11,
    CntUnplacedFca     = 5'd12,
    CntVbdcGranted     = 5'd13,
    CntVbdcDropped     = 5'd14,
    CntCmdOverflow     = 5'd15,
    CntLastPlanCycles  = 5'd16,
    CntLastPlanRecords = 5'd17
  } counter_e;
  localparam int unsigned NumCounters = 18;

  // Interrupt sources (IRQ_STATUS bits)
  localparam int unsigned IrqDeadline    = 0;
  localparam int unsigned IrqSkipped     = 1;
  localparam int unsigned IrqTimeFault   = 2;
  localparam int unsigned IrqDropped     = 3;
  localparam int unsigned IrqCmdOverflow = 4;
  localparam int unsigned IrqResponse    = 5;
  localparam int unsigned IrqPlanDone    = 6;
  localparam int unsigned NumIrqs        = 7;

  // ---------------------------------------------------------------------------
  // Configuration registers as seen by the units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LeadW-1:0]     lead;
    logic [LeadW-1:0]     min_lead;
    logic [DeadlineW-1:0] deadline;
    logic [MarginW-1:0]   margin;
    logic [HystW-1:0]     hyst_n;
    logic [ShiftW-1:0]    smooth_shift;
    esn0_t                esn0_init;
    logic [TimeoutW-1:0]  rbdc_timeout;
    burst_count_t         fca_max;
    vbdc_t                vbdc_limit;
  } config_t;

  // ---------------------------------------------------------------------------
  // Ingest message (64 bits)
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MsgRbdc = 4'h1,
    MsgVbdc = 4'h2,
    MsgEsn0 = 4'h3
  } msg_type_e;

  typedef struct packed {
    logic [3:0]  msg_type;
    logic [14:0] reserved;
    tid_t        tid;
    logic [31:0] value;
  } ingest_msg_t;

  // ---------------------------------------------------------------------------
  // Scan records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t  tid;
    vbdc_t settle_bytes;
  } scan_req_t;

  typedef struct packed {
    tid_t   tid;
    logic   present;
    group_t group;
    class_t class_min;
    rate_t  cra_kbps;
    rate_t  rbdc_kbps;
    vbdc_t  vbdc_bytes;
  } snapshot_t;

  typedef struct packed {
    tid_t                        tid;
    logic                        present;
    group_t                      group;
    logic                        no_usable;
    class_t                      pref_class;
    class_mask_t                 usable;
    logic [NumClasses-1:0][ModcodW-1:0]  modcod;
    logic [NumClasses-1:0][PayloadW-1:0] payload;
    burst_count_t                n_cra;
    burst_count_t                n_rbdc;
    vbdc_t                       vbdc_bytes;
  } demand_t;

  // ---------------------------------------------------------------------------
  // Burst request and result
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t      tid;
    row_t      row;
    logic      row_new;
    logic      seed_unit0;
    class_t    burst_class;
    modcod_t   modcod;
    category_e category;
    unit_t     target;
    payload_t  vbdc_bytes;
  } burst_req_t;

  typedef struct packed {
    logic     fit;
    carrier_t carrier;
    unit_t    start;
    row_t     row;
    logic     covers_last;
  } burst_rsp_t;

  // ---------------------------------------------------------------------------
  // Plan buffer entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t      tid;
    carrier_t  carrier;
    unit_t     start;
    class_t    burst_class;
    modcod_t   modcod;
    category_e category;
    payload_t  vbdc_bytes;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  localparam logic [3:0] KindHeader = 4'h1;
  localparam logic [3:0] KindRecord = 4'h2;

  typedef struct packed {
    logic [3:0]             kind;
    logic [3:0]             reserved0;
    sf_t                    sf;
    epoch_t                 epoch;
    logic [6:0]             reserved1;
    logic                   cra_only;
    logic [2:0]             reserved2;
    slot_count_t            records;
    logic [NumCarriers-1:0] enabled;
  } plan_header_t;

  typedef struct packed {
    logic [3:0]  kind;
    logic [3:0]  reserved0;
    sf_t         sf;
    epoch_t      epoch;
    logic [10:0] reserved1;
    tid_t        tid;
    logic [1:0]  reserved2;
    carrier_t    carrier;
    logic [6:0]  reserved3;
    unit_t       start;
    logic [4:0]  reserved4;
    class_t      burst_class;
    logic [3:0]  reserved5;
    modcod_t     modcod;
    logic [5:0]  reserved6;
    category_e   category;
    logic [3:0]  reserved7;
    payload_t    vbdc_bytes;
  } plan_record_t;

  typedef struct packed {
    logic [3:0]  kind;
    logic [3:0]  reserved0;
    sf_t         sf;
    epoch_t      epoch;
    logic [4:0]  reserved1;
    class_t      carrier_class;
    logic [6:0]  reserved2;
    unit_t       records;
  } list_header_t;

  typedef struct packed {
    logic [3:0]  kind;
    logic [14:0] reserved0;
    tid_t        tid;
    logic [6:0]  reserved1;
    unit_t       start;
    logic [3:0]  reserved2;
    modcod_t     modcod;
    logic [5:0]  reserved3;
    category_e   category;
  } list_record_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Serial compare of superframe numbers: a is at or after b
  function automatic logic sf_at_or_after(sf_t a, sf_t b);
    sf_t diff;
    diff = a - b;
    return ~diff[SfW-1];
  endfunction

  // Slots of one carrier of class k
  function automatic logic [UnitW-1:0] class_slots(class_t k);
    return unit_t'(NumUnits >> k);
  endfunction

endpackage
