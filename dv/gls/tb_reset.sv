// =============================================================================
// tb_reset.sv : control outputs known after reset from X
// =============================================================================

module tb_reset;
  import oc_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int unsigned reset_cycles;
  int unsigned check_cycles;
  int unsigned tick_cycles;

  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles) || reset_cycles < 2) reset_cycles = 16;
    if (!$value$plusargs("CHECK_CYCLES=%d", check_cycles)) check_cycles = 20_000;
    if (!$value$plusargs("TICK_CYCLES=%d", tick_cycles)) tick_cycles = 16;
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;

  logic [AxiAddrW-1:0] s_axil_awaddr = '0;
  logic                s_axil_awvalid = 1'b0;
  logic                s_axil_awready;
  logic [AxiDataW-1:0] s_axil_wdata = '0;
  logic [         3:0] s_axil_wstrb = '0;
  logic                s_axil_wvalid = 1'b0;
  logic                s_axil_wready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_bready = 1'b1;
  logic [AxiAddrW-1:0] s_axil_araddr = '0;
  logic                s_axil_arvalid = 1'b0;
  logic                s_axil_arready;
  logic [AxiDataW-1:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axil_rvalid;
  logic                s_axil_rready = 1'b1;

  logic [ IngestW-1:0] s_ingest_tdata = '0;
  logic                s_ingest_tvalid = 1'b0;
  logic                s_ingest_tready;

  logic [   PlanW-1:0] m_plan_tdata;
  logic                m_plan_tvalid;
  logic                m_plan_tready = 1'b1;
  logic                m_plan_tlast;

  logic [   ListW-1:0] m_list_tdata;
  logic [CarrierW-1:0] m_list_tdest;
  logic                m_list_tvalid;
  logic                m_list_tready = 1'b1;
  logic                m_list_tlast;

  logic                hub_tick = 1'b0;
  logic                hub_sf_sync = 1'b0;
  logic [     SfW-1:0] hub_sf_number = '0;

  logic                irq;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  oc_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_ingest_tdata (s_ingest_tdata),
      .s_ingest_tvalid(s_ingest_tvalid),
      .s_ingest_tready(s_ingest_tready),
      .m_plan_tdata   (m_plan_tdata),
      .m_plan_tvalid  (m_plan_tvalid),
      .m_plan_tready  (m_plan_tready),
      .m_plan_tlast   (m_plan_tlast),
      .m_list_tdata   (m_list_tdata),
      .m_list_tdest   (m_list_tdest),
      .m_list_tvalid  (m_list_tvalid),
      .m_list_tready  (m_list_tready),
      .m_list_tlast   (m_list_tlast),
      .hub_tick       (hub_tick),
      .hub_sf_sync    (hub_sf_sync),
      .hub_sf_number  (hub_sf_number),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  localparam int unsigned ControlCount = 15;

  localparam string ControlNames[ControlCount] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_bresp[0]",
      "s_axil_bresp[1]",
      "s_axil_arready",
      "s_axil_rvalid",
      "s_axil_rresp[0]",
      "s_axil_rresp[1]",
      "s_ingest_tready",
      "m_plan_tvalid",
      "m_plan_tlast",
      "m_list_tvalid",
      "m_list_tlast",
      "irq"
  };

  logic [ControlCount-1:0] control;

  assign control = {
    irq,
    m_list_tlast,
    m_list_tvalid,
    m_plan_tlast,
    m_plan_tvalid,
    s_ingest_tready,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready
  };

  // ---------------------------------------------------------------------------
  // Hub time
  // ---------------------------------------------------------------------------
  // A tick every tick_cycles and a sync with the tick of unit 0, so that the
  // sequencer starts planning while the outputs are watched.
  int unsigned cycle_in_tick = 0;
  int unsigned unit_count = 0;

  always @(posedge clk) begin
    hub_tick    <= 1'b0;
    hub_sf_sync <= 1'b0;
    if (rst_n && tick_cycles != 0) begin
      if (cycle_in_tick + 1 == tick_cycles) begin
        cycle_in_tick <= 0;
        hub_tick      <= 1'b1;
        if (unit_count == 0) begin
          hub_sf_sync   <= 1'b1;
          hub_sf_number <= hub_sf_number + 1'b1;
        end
        unit_count <= (unit_count + 1 == NumUnits) ? 0 : unit_count + 1;
      end else begin
        cycle_in_tick <= cycle_in_tick + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  task automatic write_reg(input logic [AxiAddrW-1:0] address, input logic [AxiDataW-1:0] data);
    @(posedge clk);
    s_axil_awaddr  <= address;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (s_axil_awready !== 1'b1);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (s_axil_wready !== 1'b1);
        s_axil_wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (s_axil_bvalid !== 1'b1);
  endtask

  task automatic read_reg(input logic [AxiAddrW-1:0] address);
    @(posedge clk);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    s_axil_arvalid <= 1'b0;
    do @(posedge clk); while (s_axil_rvalid !== 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------
  // Outputs are sampled on the falling edge, where the zero-delay netlist has
  // settled since the rising edge. They are registered, so the check starts
  // at the second edge of reset.
  int unsigned checked = 0;
  int unsigned failures = 0;
  int unsigned plan_beats = 0;
  int unsigned list_beats = 0;
  int unsigned irq_cycles = 0;
  logic        watching = 1'b0;

  always @(negedge clk) begin
    if (watching) begin
      checked++;
      if (m_plan_tvalid === 1'b1) plan_beats++;
      if (m_list_tvalid === 1'b1) list_beats++;
      if (irq === 1'b1) irq_cycles++;
      if ($isunknown(control)) begin
        failures++;
        for (int index = 0; index < ControlCount; index++) begin
          if ($isunknown(control[index]) && failures <= 20) begin
            $display("FAIL reset_x cycle %0d %s reset: %s is %b", checked, rst_n ? "after" : "in",
                     ControlNames[index], control[index]);
          end
        end
      end
    end
  end

  initial begin
    repeat (2) @(posedge clk);
    watching = 1'b1;
    repeat (reset_cycles - 2) @(posedge clk);
    rst_n <= 1'b1;

    // Enable every interrupt, then make one write and one read that are refused.
    // A lead of 2 lets the first plan finish and leave within about 30,000
    // cycles at full size.
    repeat (64) @(posedge clk);
    write_reg(RegIrqEnable, '1);
    write_reg(RegLead, 0);
    write_reg(RegLead, 2);
    read_reg(RegStatus);
    read_reg(12'hFFC);

    wait (checked >= check_cycles);
    watching = 1'b0;
    $display("reset_x: plan beats %0d, list beats %0d, cycles with irq %0d", plan_beats,
             list_beats, irq_cycles);
    if (failures == 0) begin
      $display(
          "PASS reset_x: %0d control outputs known in %0d cycles from the second edge of a %0d-cycle reset",
          ControlCount, checked, reset_cycles);
    end else begin
      $display("FAIL reset_x: unknown control outputs in %0d of %0d cycles", failures, checked);
      $error("control outputs unknown after reset");
    end
    $finish;
  end

endmodule
