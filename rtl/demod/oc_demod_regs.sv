// =============================================================================
// oc_demod_regs.sv : burst demodulator AXI4-Lite registers, counters, MODCOD
//                    banks and their references
// =============================================================================

// The port behaves as the scheduler's: one write and one read at a time, the
// write address and data in either order, the write taken when both are held.
// Unlike the scheduler, an address that section 4.1 does not list reads 0 and
// takes writes without effect, with OKAY. SLVERR is returned for a WINDOW write
// above 8 and for a write to the EPOCH or MODCOD words of a referenced bank.
module oc_demod_regs
  import oc_demod_pkg::*;
#(
    // Width of a bank's reference count (table banks plus bursts in flight)
    parameter int unsigned RefCountW = 12
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [AxiAddrW-1:0] s_axil_awaddr,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [AxiDataW-1:0] s_axil_wdata,
    // The strobes are ignored because every write covers the whole register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [         1:0] s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [AxiAddrW-1:0] s_axil_araddr,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [AxiDataW-1:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,

    // Settings and MODCOD entries
    oc_demod_cfg_if.regs    settings,
    oc_demod_modcod_if.regs modcod,

    // Counter events of the plan, the ingest and the output
    oc_demod_event_if.regs plan_events,
    oc_demod_event_if.regs ingest_events,
    oc_demod_event_if.regs out_events,

    // Bank references: table banks (plan), burst takes at window start
    // (ingest) and burst releases at trailers (output)
    oc_demod_ref_if.regs plan_refs,
    oc_demod_ref_if.regs ingest_refs,
    oc_demod_ref_if.regs out_refs,

    // A sample beat has been taken (level or pulse; kept here)
    input logic input_seen,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  localparam logic [AxiAddrW-1:0] RegId = 12'h000;
  localparam logic [AxiAddrW-1:0] RegStatus = 12'h004;
  localparam logic [AxiAddrW-1:0] RegIrqStatus = 12'h008;
  localparam logic [AxiAddrW-1:0] RegIrqEnable = 12'h00C;
  localparam logic [AxiAddrW-1:0] RegWindow = 12'h010;
  localparam logic [AxiAddrW-1:0] RegThreshold = 12'h014;
  localparam logic [AxiAddrW-1:0] RegLoopGain = 12'h018;
  localparam logic [AxiAddrW-1:0] RegPilot = 12'h01C;
  localparam logic [AxiAddrW-1:0] RegUw0 = 12'h020;
  localparam logic [AxiAddrW-1:0] RegUw1 = 12'h024;
  localparam logic [AxiAddrW-1:0] RegUw2 = 12'h028;
  localparam logic [AxiAddrW-1:0] RegUw3 = 12'h02C;
  localparam logic [AxiAddrW-1:0] RegBank0Epoch = 12'h040;
  localparam logic [AxiAddrW-1:0] RegBank1Epoch = 12'h044;

  // Counters at 0x080 + 4 n, MODCOD words at 0x100 + 0x40 b + 4 i
  localparam logic [AxiAddrW-1:7] CounterPage = 5'b00001;
  localparam logic [AxiAddrW-1:7] ModcodPage = 5'b00010;
  localparam int unsigned CounterIndexW = 5;

  localparam logic [ThresholdW-1:0] ThresholdReset = ThresholdW'(144);
  localparam logic [ShiftW-1:0] KpReset = ShiftW'(1);
  localparam logic [ShiftW-1:0] KiReset = ShiftW'(8);
  localparam logic [15:0] PilotReset = 16'h4B1E;
  localparam logic [127:0] UwReset = {32'h8E71B24D, 32'hC3A5960F, 32'h5E4D3A27, 32'h1ACFFC1D};

  localparam config_t ConfigReset = '{
      window: WindowW'(WindowMax),
      threshold: ThresholdReset,
      kp: KpReset,
      ki: KiReset,
      pilot: PilotReset,
      uw: UwReset
  };

  // MODCOD entry word of section 4.5
  function automatic logic [AxiDataW-1:0] entry_word(input modcod_entry_t entry);
    logic [AxiDataW-1:0] word;
    word        = '0;
    word[1:0]   = entry.modulation;
    word[6:2]   = entry.shift;
    word[16:7]  = entry.r1;
    word[26:17] = entry.r2;
    return word;
  endfunction

  function automatic modcod_entry_t word_entry(input logic [26:0] word);
    modcod_entry_t entry;
    entry.modulation = word[1:0];
    entry.shift      = word[6:2];
    entry.r1         = word[16:7];
    entry.r2         = word[26:17];
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank references (section 8.2)
  // ---------------------------------------------------------------------------
  logic [1:0][RefCountW-1:0] ref_count;
  logic [1:0][RefCountW-1:0] ref_held;
  logic [1:0]                plan_take;
  logic [1:0]                plan_take_q;
  logic [1:0]                held;

  // A take in the cycle of a write refuses it too: the list that takes the
  // reference chose the bank from the registers of that cycle. The plan's
  // take comes from the list port late in the cycle, so it enters the held
  // count a cycle later and counts beside it until then. ref_count is the
  // whole count.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      plan_take[b] = plan_refs.take && (plan_refs.take_bank == 1'(b));
      ref_count[b] = ref_held[b] + RefCountW'(plan_take_q[b]);
      held[b]      = (ref_held[b] != '0) || plan_take_q[b]
                  || (ingest_refs.take && (ingest_refs.take_bank == 1'(b)))
                  || (out_refs.take && (out_refs.take_bank == 1'(b)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_held    <= '0;
      plan_take_q <= '0;
    end else begin
      plan_take_q <= plan_take;
      for (int b = 0; b < 2; b++) begin
        ref_held[b] <= ref_count[b]
            + RefCountW'(ingest_refs.take && (ingest_refs.take_bank == 1'(b)))
            + RefCountW'(out_refs.take && (out_refs.take_bank == 1'(b)))
            - RefCountW'(plan_refs.release_ref && (plan_refs.release_bank == 1'(b)))
            - RefCountW'(ingest_refs.release_ref && (ingest_refs.release_bank == 1'(b)))
            - RefCountW'(out_refs.release_ref && (out_refs.release_bank == 1'(b)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  logic [AxiAddrW-1:0] aw_addr;
  logic [AxiDataW-1:0] w_data;
  logic                write_fire;
  logic                write_error;
  logic                write_ok;
  logic                write_modcod;
  logic                write_bank;
  logic                write_bank_word;
  logic                write_refused;

  oc_axil_write #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .write_addr    (aw_addr),
      .write_data    (w_data),
      .write_fire    (write_fire),
      .write_error   (write_error)
  );

  // Bank of an EPOCH or MODCOD word, and whether the write is refused
  assign write_modcod   = (aw_addr[AxiAddrW-1:7] == ModcodPage) && (aw_addr[1:0] == 2'b00);
  assign write_bank     = write_modcod ? aw_addr[6] : aw_addr[2];
  assign write_bank_word = (aw_addr == RegBank0Epoch) || (aw_addr == RegBank1Epoch) || write_modcod;
  assign write_refused   = write_bank_word && (held[write_bank] || plan_take[write_bank]);

  assign write_error    = write_refused
                       || ((aw_addr == RegWindow) && (w_data[WindowW-1:0] > WindowW'(WindowMax)));
  assign write_ok       = write_fire & ~write_error;

  // ---------------------------------------------------------------------------
  // Writable registers
  // ---------------------------------------------------------------------------
  logic          [          1:0] epoch_valid;
  logic          [   EpochW-1:0] epoch_first [2];
  modcod_entry_t                 bank_entry  [2][Modcods];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings.cfg     <= ConfigReset;
      epoch_valid <= '0;
      epoch_first[0] <= '0;
      epoch_first[1] <= '0;
    end else if (write_ok) begin
      case (aw_addr)
        RegWindow:    settings.cfg.window <= w_data[WindowW-1:0];
        RegThreshold: settings.cfg.threshold <= w_data[ThresholdW-1:0];
        RegLoopGain: begin
          settings.cfg.kp <= w_data[ShiftW-1:0];
          settings.cfg.ki <= w_data[8+:ShiftW];
        end
        RegPilot:     settings.cfg.pilot <= w_data[15:0];
        RegUw0:       settings.cfg.uw[31:0] <= w_data;
        RegUw1:       settings.cfg.uw[63:32] <= w_data;
        RegUw2:       settings.cfg.uw[95:64] <= w_data;
        RegUw3:       settings.cfg.uw[127:96] <= w_data;
        RegBank0Epoch: begin
          epoch_valid[0] <= w_data[31];
          epoch_first[0] <= w_data[EpochW-1:0];
        end
        RegBank1Epoch: begin
          epoch_valid[1] <= w_data[31];
          epoch_first[1] <= w_data[EpochW-1:0];
        end
        default: ;
      endcase
    end
  end

  // MODCOD banks in flops, reset 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < Modcods; i++) begin
          bank_entry[b][i] <= '0;
        end
      end
    end else if (write_ok && write_modcod) begin
      bank_entry[aw_addr[6]][aw_addr[5:2]] <= word_entry(w_data[26:0]);
    end
  end

  assign settings.bank_valid = epoch_valid;
  assign settings.bank_first = epoch_first;

  // The demapper's entry follows its bank and index in the same cycle.
  assign modcod.entry   = bank_entry[modcod.bank][modcod.index];

  // ---------------------------------------------------------------------------
  // Counters (section 4.4)
  // ---------------------------------------------------------------------------
  logic [Counters-1:0][1:0] count_step;
  logic [Counters-1:0][31:0] counter;
  logic                      refused_event;

  assign refused_event = write_fire & write_refused;

  // Each counter is pulsed by one unit only; the pulses are added all the same.
  always_comb begin
    for (int n = 0; n < Counters; n++) begin
      count_step[n] = 2'(plan_events.count[n]) + 2'(ingest_events.count[n])
                    + 2'(out_events.count[n]);
    end
  end

  // A read in the cycle of an increment sees the value before it.
  // BANK_REFUSED, raised here only, loads its next value from a register that
  // holds it ready, because the refusal waits for the plan's take late in the
  // cycle.
  logic [31:0] refused_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter      <= '0;
      refused_next <= 32'd1;
    end else begin
      for (int n = 0; n < Counters; n++) begin
        if (n != CountBankRefused) begin
          counter[n] <= counter[n] + 32'(count_step[n]);
        end
      end
      if (refused_event) begin
        counter[CountBankRefused] <= refused_next;
        refused_next              <= refused_next + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt (section 4.3)
  // ---------------------------------------------------------------------------
  logic [IrqCauses-1:0] irq_status;
  logic [IrqCauses-1:0] irq_enable;
  logic [IrqCauses-1:0] irq_status_next;
  logic [IrqCauses-1:0] irq_enable_next;
  logic [IrqCauses-1:0] irq_clear;
  logic [IrqCauses-1:0] irq_events;
  // BURSTS, DETECTED and LISTS raise no interrupt.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ Counters-1:0] count_event;
  /* verilator lint_on UNUSEDSIGNAL */

  assign count_event = plan_events.count | ingest_events.count | out_events.count;

  always_comb begin
    irq_events                 = '0;
    irq_events[IrqMissed]      = count_event[CountMissed];
    irq_events[IrqLate]        = count_event[CountLate];
    irq_events[IrqGap]         = count_event[CountGap];
    irq_events[IrqOverrun]     = count_event[CountOverrun];
    irq_events[IrqNoEpoch]     = count_event[CountNoEpoch];
    irq_events[IrqDrop]        = count_event[CountBurstsDropped] | count_event[CountLlrDropped]
                               | count_event[CountReportsDropped];
    irq_events[IrqBadBeat]     = count_event[CountBadBeats];
    irq_events[IrqListError]   = count_event[CountListErrors];
    irq_events[IrqBankRefused] = count_event[CountBankRefused] | refused_event;
  end

  assign irq_clear = (write_ok && aw_addr == RegIrqStatus) ? w_data[IrqCauses-1:0] : '0;

  // An event in the cycle of its clear leaves the bit set.
  assign irq_status_next = (irq_status & ~irq_clear) | irq_events;

  assign irq_enable_next = (write_ok && aw_addr == RegIrqEnable) ? w_data[IrqCauses-1:0]
                                                                 : irq_enable;

  // irq is a register loaded from the next status and enables, so that it
  // changes with IRQ_STATUS and cannot pulse when a bit is set and its enable
  // cleared at the same edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= seen_q | input_seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic [     AxiAddrW-1:0] ar_addr;
  logic [     AxiDataW-1:0] read_data;
  logic [CounterIndexW-1:0] counter_index;
  logic                     counter_hit;
  logic                     modcod_hit;

  // The index is below Counters where it is read (counter_hit); the function
  // keeps synthesis from an index past the last counter.
  function automatic logic [CounterIndexW-1:0] counter_at(input logic [CounterIndexW-1:0] index);
    return (index < CounterIndexW'(Counters)) ? index : '0;
  endfunction

  // Every read answers OKAY, and no logic waits on the read itself.
  /* verilator lint_off PINCONNECTEMPTY */
  oc_axil_read #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .read_addr     (ar_addr),
      .read_fire     (),
      .read_data     (read_data),
      .read_error    (1'b0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign counter_index = ar_addr[CounterIndexW+1:2];
  assign counter_hit   = (ar_addr[AxiAddrW-1:7] == CounterPage) && (ar_addr[1:0] == 2'b00)
                      && (counter_index < CounterIndexW'(Counters));
  assign modcod_hit    = (ar_addr[AxiAddrW-1:7] == ModcodPage) && (ar_addr[1:0] == 2'b00);

  always_comb begin
    read_data = '0;
    case (ar_addr)
      RegId:         read_data = DemodId;
      RegStatus:     read_data = AxiDataW'({seen_q, ref_count[1] == '0, ref_count[0] == '0});
      RegIrqStatus:  read_data = AxiDataW'(irq_status);
      RegIrqEnable:  read_data = AxiDataW'(irq_enable);
      RegWindow:     read_data = AxiDataW'(settings.cfg.window);
      RegThreshold:  read_data = AxiDataW'(settings.cfg.threshold);
      RegLoopGain:   read_data = AxiDataW'({settings.cfg.ki, 4'b0000, settings.cfg.kp});
      RegPilot:      read_data = AxiDataW'(settings.cfg.pilot);
      RegUw0:        read_data = settings.cfg.uw[31:0];
      RegUw1:        read_data = settings.cfg.uw[63:32];
      RegUw2:        read_data = settings.cfg.uw[95:64];
      RegUw3:        read_data = settings.cfg.uw[127:96];
      RegBank0Epoch: read_data = {epoch_valid[0], 23'b0, epoch_first[0]};
      RegBank1Epoch: read_data = {epoch_valid[1], 23'b0, epoch_first[1]};
      default: begin
        if (counter_hit) begin
          read_data = counter[counter_at(counter_index)];
        end else if (modcod_hit) begin
          read_data = entry_word(bank_entry[ar_addr[6]][ar_addr[5:2]]);
        end
      end
    endcase
  end

endmodule
