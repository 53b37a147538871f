// =============================================================================
// oc_demod_regs_tb.sv : register block unit testbench
// =============================================================================

// Directed cases of spec section 4 and 8.2: reset values, field widths, the
// SLVERR cases, counters, interrupts and bank references. Every expected value
// is taken from the specification.
module oc_demod_regs_tb;
  import oc_demod_pkg::*;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  logic [AxiAddrW-1:0] awaddr;
  logic                awvalid;
  logic                awready;
  logic [AxiDataW-1:0] wdata;
  logic                wvalid;
  logic                wready;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [AxiAddrW-1:0] araddr;
  logic                arvalid;
  logic                arready;
  logic [AxiDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;
  logic                input_seen;
  logic                irq;

  oc_demod_cfg_if    settings ();
  oc_demod_modcod_if modcod ();
  oc_demod_event_if  plan_events ();
  oc_demod_event_if  ingest_events ();
  oc_demod_event_if  out_events ();
  oc_demod_ref_if    plan_refs ();
  oc_demod_ref_if    ingest_refs ();
  oc_demod_ref_if    out_refs ();

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  oc_demod_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .settings      (settings.regs),
      .modcod        (modcod.regs),
      .plan_events   (plan_events.regs),
      .ingest_events (ingest_events.regs),
      .out_events    (out_events.regs),
      .plan_refs     (plan_refs.regs),
      .ingest_refs   (ingest_refs.regs),
      .out_refs      (out_refs.regs),
      .input_seen    (input_seen),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int failures = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failures++;
      $error("FAILED: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  task automatic write(input int addr, input logic [31:0] data, output logic [1:0] resp,
                       input bit data_first = 1'b0);
    @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    if (data_first) begin
      do @(posedge clk); while (!wready);
      @(negedge clk);
      wvalid = 1'b0;
      repeat (2) @(negedge clk);
    end
    awvalid = 1'b1;
    awaddr  = AxiAddrW'(addr);
    fork
      begin
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        if (!data_first) begin
          do @(posedge clk); while (!wready);
          @(negedge clk);
          wvalid = 1'b0;
        end
      end
    join
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read(input int addr, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = AxiAddrW'(addr);
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(input int addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    check(data == want && resp == Okay,
          $sformatf("%s: read 0x%03x gives 0x%08x (resp %0d), want 0x%08x", what, addr, data, resp,
                    want));
  endtask

  task automatic expect_write(input int addr, input logic [31:0] data, input logic [1:0] want,
                              input string what, input bit data_first = 1'b0);
    logic [1:0] resp;
    write(addr, data, resp, data_first);
    check(resp == want, $sformatf("%s: write 0x%03x answers %0d, want %0d", what, addr, resp, want));
  endtask

  // ---------------------------------------------------------------------------
  // Event and reference pulses, one cycle each, driven at the negedge
  // ---------------------------------------------------------------------------
  task automatic pulse_events(input logic [Counters-1:0] plan, input logic [Counters-1:0] ingest,
                              input logic [Counters-1:0] out);
    @(negedge clk);
    plan_events.count   = plan;
    ingest_events.count = ingest;
    out_events.count    = out;
    @(negedge clk);
    plan_events.count   = '0;
    ingest_events.count = '0;
    out_events.count    = '0;
  endtask

  task automatic ref_pulse(input int source, input bit take, input bit release_ref, input bit bank);
    @(negedge clk);
    case (source)
      0: begin
        plan_refs.take = take; plan_refs.take_bank = bank;
        plan_refs.release_ref = release_ref; plan_refs.release_bank = bank;
      end
      1: begin
        ingest_refs.take = take; ingest_refs.take_bank = bank;
        ingest_refs.release_ref = release_ref; ingest_refs.release_bank = bank;
      end
      default: begin
        out_refs.take = take; out_refs.take_bank = bank;
        out_refs.release_ref = release_ref; out_refs.release_bank = bank;
      end
    endcase
    @(negedge clk);
    plan_refs.take = 1'b0; plan_refs.release_ref = 1'b0;
    ingest_refs.take = 1'b0; ingest_refs.release_ref = 1'b0;
    out_refs.take = 1'b0; out_refs.release_ref = 1'b0;
  endtask

  function automatic logic [Counters-1:0] one(input int n);
    return Counters'(1) << n;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  logic [31:0] data;
  logic [ 1:0] resp;

  initial begin
    awvalid = 1'b0; wvalid = 1'b0; bready = 1'b0; arvalid = 1'b0; rready = 1'b0;
    awaddr = '0; wdata = '0; araddr = '0; input_seen = 1'b0;
    plan_events.count = '0; ingest_events.count = '0; out_events.count = '0;
    plan_refs.take = 1'b0; plan_refs.take_bank = 1'b0;
    plan_refs.release_ref = 1'b0; plan_refs.release_bank = 1'b0;
    ingest_refs.take = 1'b0; ingest_refs.take_bank = 1'b0;
    ingest_refs.release_ref = 1'b0; ingest_refs.release_bank = 1'b0;
    out_refs.take = 1'b0; out_refs.take_bank = 1'b0;
    out_refs.release_ref = 1'b0; out_refs.release_bank = 1'b0;
    modcod.bank = 1'b0; modcod.index = '0;
    repeat (3) @(negedge clk);
    check(!awready && !wready && !arready && !irq, "ready and irq low in reset");
    rst_n = 1'b1;

    // -------------------------------------------------------------------------
    // Reset values (4.1)
    // -------------------------------------------------------------------------
    expect_read(12'h000, 32'h4F43_4444, "ID");
    expect_read(12'h004, 32'h0000_0003, "STATUS: both banks free, no input");
    expect_read(12'h008, 32'h0, "IRQ_STATUS");
    expect_read(12'h00C, 32'h0, "IRQ_ENABLE");
    expect_read(12'h010, 32'd8, "WINDOW");
    expect_read(12'h014, 32'd144, "THRESHOLD");
    expect_read(12'h018, 32'h0000_0801, "LOOP_GAIN");
    expect_read(12'h01C, 32'h0000_4B1E, "PILOT");
    expect_read(12'h020, 32'h1ACF_FC1D, "UW0");
    expect_read(12'h024, 32'h5E4D_3A27, "UW1");
    expect_read(12'h028, 32'hC3A5_960F, "UW2");
    expect_read(12'h02C, 32'h8E71_B24D, "UW3");
    expect_read(12'h040, 32'h0, "BANK0_EPOCH");
    expect_read(12'h044, 32'h0, "BANK1_EPOCH");
    for (int n = 0; n < 14; n++) expect_read(12'h080 + 4 * n, 32'h0, "counter");
    for (int i = 0; i < 32; i++) expect_read(12'h100 + 4 * i, 32'h0, "MODCOD entry");
    check(settings.cfg.window == 4'd8 && settings.cfg.threshold == 10'd144
          && settings.cfg.kp == 4'd1 && settings.cfg.ki == 4'd8 && settings.cfg.pilot == 16'h4B1E
          && settings.cfg.uw == 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D,
          "settings at reset");

    // -------------------------------------------------------------------------
    // Fields and widths
    // -------------------------------------------------------------------------
    expect_write(12'h010, 32'hFFFF_FFF3, Okay, "WINDOW 3 with high bits");
    expect_read(12'h010, 32'd3, "WINDOW keeps bits 3:0");
    check(settings.cfg.window == 4'd3, "settings window 3");
    expect_write(12'h010, 32'd9, Slverr, "WINDOW 9 refused");
    expect_read(12'h010, 32'd3, "WINDOW unchanged after SLVERR");
    expect_write(12'h010, 32'd8, Okay, "WINDOW 8", 1'b1);
    expect_read(12'h010, 32'd8, "WINDOW 8 with the data first");
    expect_write(12'h014, 32'hFFFF_FFFF, Okay, "THRESHOLD");
    expect_read(12'h014, 32'h3FF, "THRESHOLD keeps bits 9:0");
    expect_write(12'h018, 32'hFFFF_F5F2, Okay, "LOOP_GAIN");
    expect_read(12'h018, 32'h0000_0502, "LOOP_GAIN keeps bits 3:0 and 11:8");
    check(settings.cfg.kp == 4'd2 && settings.cfg.ki == 4'd5, "settings kp 2 ki 5");
    expect_write(12'h01C, 32'h1234_5678, Okay, "PILOT");
    expect_read(12'h01C, 32'h0000_5678, "PILOT keeps bits 15:0");
    expect_write(12'h024, 32'hDEAD_BEEF, Okay, "UW1");
    check(settings.cfg.uw[63:32] == 32'hDEAD_BEEF, "UW1 in settings bits 63:32");
    expect_write(12'h00C, 32'hFFFF_FFFF, Okay, "IRQ_ENABLE");
    expect_read(12'h00C, 32'h1FF, "IRQ_ENABLE keeps nine bits");
    expect_write(12'h00C, 32'h0, Okay, "IRQ_ENABLE off");

    // Unlisted addresses read 0 and take writes with OKAY; RO words ignore
    // writes.
    expect_write(12'h030, 32'hFFFF_FFFF, Okay, "unlisted 0x030");
    expect_read(12'h030, 32'h0, "unlisted 0x030");
    expect_read(12'h0B8, 32'h0, "past the last counter");
    expect_read(12'h180, 32'h0, "past the MODCOD banks");
    expect_read(12'h011, 32'h0, "misaligned");
    expect_write(12'h000, 32'h0, Okay, "write to ID");
    expect_read(12'h000, 32'h4F43_4444, "ID after a write");

    // MODCOD entry 4.5: 16APSK, shift 7, r1 203, r2 579
    expect_write(12'h100 + 4 * 5, (579 << 17) | (203 << 7) | (7 << 2) | 2 | 32'hF800_0000, Okay,
                 "BANK0 entry 5");
    expect_read(12'h100 + 4 * 5, (579 << 17) | (203 << 7) | (7 << 2) | 2, "BANK0 entry 5");
    expect_write(12'h140 + 4 * 15, (100 << 17) | (50 << 7) | (31 << 2) | 1, Okay, "BANK1 entry 15");
    @(negedge clk);
    modcod.bank  = 1'b0;
    modcod.index = 4'd5;
    #1;
    check(modcod.entry.modulation == 2'd2 && modcod.entry.shift == 5'd7
          && modcod.entry.r1 == 10'd203 && modcod.entry.r2 == 10'd579, "demapper entry 0/5");
    modcod.bank  = 1'b1;
    modcod.index = 4'd15;
    #1;
    check(modcod.entry.modulation == 2'd1 && modcod.entry.shift == 5'd31
          && modcod.entry.r1 == 10'd50 && modcod.entry.r2 == 10'd100, "demapper entry 1/15");

    expect_write(12'h040, 32'h8000_00F0, Okay, "BANK0_EPOCH");
    expect_read(12'h040, 32'h8000_00F0, "BANK0_EPOCH");
    check(settings.bank_valid == 2'b01 && settings.bank_first[0] == 8'hF0, "bank 0 tag in settings");

    // -------------------------------------------------------------------------
    // Counters and interrupts (4.3, 4.4)
    // -------------------------------------------------------------------------
    pulse_events(one(CountLists) | one(CountListErrors), one(CountBadBeats),
                 one(CountBursts) | one(CountMissed));
    pulse_events('0, '0, one(CountBursts));
    expect_read(12'h080, 32'd2, "BURSTS");
    expect_read(12'h088, 32'd1, "MISSED");
    expect_read(12'h0A8, 32'd1, "BAD_BEATS");
    expect_read(12'h0AC, 32'd1, "LIST_ERRORS");
    expect_read(12'h0B4, 32'd1, "LISTS");
    expect_read(12'h008, 32'h0C1, "IRQ_STATUS: MISSED, BAD_BEAT, LIST_ERROR");
    check(!irq, "irq low while disabled");
    pulse_events('0, '0, one(CountLlrDropped));
    expect_read(12'h008, 32'h0E1, "DROP from LLR_DROPPED");
    expect_write(12'h00C, 32'h001, Okay, "enable MISSED");
    @(negedge clk);
    check(irq, "irq high for MISSED");
    expect_write(12'h008, 32'h001, Okay, "clear MISSED");
    @(negedge clk);
    check(!irq, "irq low after the clear");
    expect_read(12'h008, 32'h0E0, "IRQ_STATUS after the clear");

    // A clear in the cycle of an event leaves the bit set, and a read in the
    // cycle of an increment sees the value before it.
    fork
      expect_write(12'h008, 32'h001, Okay, "clear MISSED with an event");
      begin
        // The write is taken two cycles after the address and data are
        // offered; the event pulses in that cycle.
        @(negedge clk);
        @(negedge clk);
        out_events.count = one(CountMissed);
        @(negedge clk);
        out_events.count = '0;
      end
    join
    expect_read(12'h008, 32'h0E1, "MISSED set by the event of the clearing cycle");
    expect_read(12'h088, 32'd2, "MISSED counted");

    // One cycle earlier, the event's bit is cleared by the write.
    fork
      expect_write(12'h008, 32'h001, Okay, "clear MISSED after an event");
      begin
        @(negedge clk);
        out_events.count = one(CountMissed);
        @(negedge clk);
        out_events.count = '0;
      end
    join
    expect_read(12'h008, 32'h0E0, "MISSED cleared by the write after its event");
    expect_read(12'h088, 32'd3, "MISSED counted again");

    fork
      expect_read(12'h080, 32'd2, "BURSTS read in the cycle of an increment");
      begin
        // The read is taken in the second cycle after it is offered.
        @(negedge clk);
        @(negedge clk);
        out_events.count = one(CountBursts);
        @(negedge clk);
        out_events.count = '0;
      end
    join
    expect_read(12'h080, 32'd3, "BURSTS after the increment");
    expect_write(12'h008, 32'hFFFF_FFFF, Okay, "clear all");
    expect_read(12'h008, 32'h0, "IRQ_STATUS cleared");

    // -------------------------------------------------------------------------
    // Bank references (8.2)
    // -------------------------------------------------------------------------
    ref_pulse(0, 1'b1, 1'b0, 1'b0);   // plan takes bank 0
    ref_pulse(1, 1'b1, 1'b0, 1'b0);   // a burst takes bank 0
    expect_read(12'h004, 32'h0000_0002, "STATUS: bank 0 referenced");
    expect_write(12'h040, 32'h8000_0001, Slverr, "BANK0_EPOCH refused");
    expect_write(12'h100, 32'h3, Slverr, "BANK0 entry 0 refused");
    expect_read(12'h040, 32'h8000_00F0, "BANK0_EPOCH unchanged");
    expect_read(12'h100, 32'h0, "BANK0 entry 0 unchanged");
    expect_read(12'h0B0, 32'd2, "BANK_REFUSED counts two");
    expect_read(12'h008, 32'h100, "BANK_REFUSED raised");
    expect_write(12'h140, 32'h3, Okay, "BANK1 entry 0 taken while bank 1 is free");
    expect_write(12'h044, 32'h8000_0010, Okay, "BANK1_EPOCH taken while bank 1 is free");
    ref_pulse(2, 1'b0, 1'b1, 1'b0);   // the burst releases
    expect_read(12'h004, 32'h0000_0002, "STATUS: bank 0 still held by its table bank");
    ref_pulse(0, 1'b0, 1'b1, 1'b0);   // the table bank releases
    expect_read(12'h004, 32'h0000_0003, "STATUS: bank 0 free again");
    expect_write(12'h040, 32'h8000_0001, Okay, "BANK0_EPOCH taken when free");

    // A take in the cycle of the write refuses it.
    fork
      expect_write(12'h044, 32'h8000_0020, Slverr, "BANK1_EPOCH refused by a take of its cycle");
      begin
        @(negedge clk);
        @(negedge clk);
        plan_refs.take = 1'b1;
        plan_refs.take_bank = 1'b1;
        @(negedge clk);
        plan_refs.take = 1'b0;
      end
    join
    expect_read(12'h044, 32'h8000_0010, "BANK1_EPOCH unchanged");
    ref_pulse(0, 1'b0, 1'b1, 1'b1);
    expect_read(12'h004, 32'h0000_0003, "STATUS: both free");

    // Input seen is kept.
    @(negedge clk);
    input_seen = 1'b1;
    @(negedge clk);
    input_seen = 1'b0;
    expect_read(12'h004, 32'h0000_0007, "STATUS: input seen");

    if (failures == 0) begin
      $display("PASS oc_demod_regs_tb");
    end else begin
      $display("FAIL oc_demod_regs_tb: %0d failed checks", failures);
      $fatal(1, "oc_demod_regs_tb failed");
    end
    $finish;
  end

  initial begin
    repeat (100_000) @(posedge clk);
    $fatal(1, "FAIL oc_demod_regs_tb: watchdog");
  end

endmodule
