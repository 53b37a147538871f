// =============================================================================
// oc_cmd_counters.sv : event counters and interrupt sources
// =============================================================================

module oc_cmd_counters
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,

          oc_event_if.cmd events,
    input logic           cmd_overflow,

    output logic [NumCounters-1:0][CountW-1:0] counters,
    output logic [    NumIrqs-1:0]             irq_events
);

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  logic [NumCounters-1:0] bump;
  logic [NumCounters-1:0] bump_q;
  logic [     CountW-1:0] clipped_q;
  logic [     CountW-1:0] discarded_q;
  logic [     CountW-1:0] moved_q;
  logic [     CountW-1:0] unplaced_q;
  logic [     CountW-1:0] cycles_q;
  logic [     CountW-1:0] records_q;

  always_comb begin
    bump                     = '0;
    bump[CntPlansDone]       = events.plan_done;
    bump[CntPlansCraOnly]    = events.plan_cra_only;
    bump[CntPlansSkipped]    = events.plan_skipped;
    bump[CntPlansDropped]    = events.plan_dropped;
    bump[CntTimeFaults]      = events.time_fault;
    bump[CntIngestDropped]   = events.ingest_dropped;
    bump[CntVbdcClipped]     = events.vbdc_clipped;
    bump[CntVbdcDiscarded]   = events.vbdc_discarded;
    bump[CntNoUsableClass]   = events.no_usable_class;
    bump[CntUnplacedCra]     = events.unplaced[CatCra];
    bump[CntUnplacedRbdc]    = events.unplaced[CatRbdc];
    bump[CntUnplacedVbdc]    = events.unplaced[CatVbdc];
    bump[CntUnplacedFca]     = events.unplaced[CatFca];
    bump[CntVbdcGranted]     = events.vbdc_granted;
    bump[CntVbdcDropped]     = events.vbdc_dropped;
    bump[CntCmdOverflow]     = cmd_overflow;
    bump[CntLastPlanCycles]  = events.plan_done;
    bump[CntLastPlanRecords] = events.plan_emitted;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bump_q      <= '0;
      clipped_q   <= '0;
      discarded_q <= '0;
      moved_q     <= '0;
      unplaced_q  <= '0;
      cycles_q    <= '0;
      records_q   <= '0;
    end else begin
      bump_q      <= bump;
      clipped_q   <= CountW'(events.vbdc_clipped_bytes);
      discarded_q <= CountW'(events.vbdc_discarded_bytes);
      moved_q     <= events.vbdc_bytes;
      unplaced_q  <= CountW'(events.unplaced_bursts);
      cycles_q    <= events.plan_cycles;
      records_q   <= CountW'(events.plan_records);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [NumCounters-1:0][CountW-1:0] step;

  always_comb begin
    for (int unsigned i = 0; i < NumCounters; i++) begin
      step[i] = CountW'(1'b1);
    end
    step[CntVbdcClipped]   = clipped_q;
    step[CntVbdcDiscarded] = discarded_q;
    step[CntVbdcGranted]   = moved_q;
    step[CntVbdcDropped]   = moved_q;
    step[CntUnplacedCra]   = unplaced_q;
    step[CntUnplacedRbdc]  = unplaced_q;
    step[CntUnplacedVbdc]  = unplaced_q;
    step[CntUnplacedFca]   = unplaced_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        if (bump_q[i]) begin
          counters[i] <= counters[i] + step[i];
        end
      end
      if (bump_q[CntLastPlanCycles]) begin
        counters[CntLastPlanCycles] <= cycles_q;
      end
      if (bump_q[CntLastPlanRecords]) begin
        counters[CntLastPlanRecords] <= records_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt sources
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_events                 = '0;
    irq_events[IrqDeadline]    = bump_q[CntPlansCraOnly];
    irq_events[IrqSkipped]     = bump_q[CntPlansSkipped];
    irq_events[IrqTimeFault]   = bump_q[CntTimeFaults];
    irq_events[IrqDropped]     = bump_q[CntPlansDropped];
    irq_events[IrqCmdOverflow] = bump_q[CntCmdOverflow];
    irq_events[IrqPlanDone]    = bump_q[CntPlansDone];
  end

endmodule
