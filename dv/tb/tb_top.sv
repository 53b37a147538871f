// =============================================================================
// tb_top.sv : top-level testbench of oc_top
// =============================================================================

`ifndef TB_TERMINALS
`define TB_TERMINALS 256
`endif

module tb_top;
  import oc_pkg::*;

  localparam int unsigned Terminals = `TB_TERMINALS;

  // ---------------------------------------------------------------------------
  // Clock and bundles
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #5 clk = ~clk;

  oc_sys_tb_if sys (.clk(clk));

  oc_axil_tb_if axil (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_ingest_tb_if ingest (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_plan_tb_if plan (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_list_tb_if list (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_hub_tb_if hub (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic irq;

  // A netlist carries no parameters, so it must be built for TB_TERMINALS
  oc_top #(
`ifndef TB_NETLIST
      .Terminals(Terminals)
`endif
  ) u_dut (
      .clk            (clk),
      .rst_n          (sys.rst_n),
      .s_axil_awaddr  (axil.awaddr),
      .s_axil_awvalid (axil.awvalid),
      .s_axil_awready (axil.awready),
      .s_axil_wdata   (axil.wdata),
      .s_axil_wstrb   (axil.wstrb),
      .s_axil_wvalid  (axil.wvalid),
      .s_axil_wready  (axil.wready),
      .s_axil_bresp   (axil.bresp),
      .s_axil_bvalid  (axil.bvalid),
      .s_axil_bready  (axil.bready),
      .s_axil_araddr  (axil.araddr),
      .s_axil_arvalid (axil.arvalid),
      .s_axil_arready (axil.arready),
      .s_axil_rdata   (axil.rdata),
      .s_axil_rresp   (axil.rresp),
      .s_axil_rvalid  (axil.rvalid),
      .s_axil_rready  (axil.rready),
      .s_ingest_tdata (ingest.tdata),
      .s_ingest_tvalid(ingest.tvalid),
      .s_ingest_tready(ingest.tready),
      .m_plan_tdata   (plan.tdata),
      .m_plan_tvalid  (plan.tvalid),
      .m_plan_tready  (plan.tready),
      .m_plan_tlast   (plan.tlast),
      .m_list_tdata   (list.tdata),
      .m_list_tdest   (list.tdest),
      .m_list_tvalid  (list.tvalid),
      .m_list_tready  (list.tready),
      .m_list_tlast   (list.tlast),
      .hub_tick       (hub.tick),
      .hub_sf_sync    (hub.sync),
      .hub_sf_number  (hub.number),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Cycle count and watchdog
  // ---------------------------------------------------------------------------
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
  end

  always @(posedge clk) begin
    oc_tb_pkg::tb_cycle = sys.cycle;
    if (sys.cycle >= max_cycles) begin
      $display("FAIL %s watchdog: no end after %0d cycles", oc_tb_pkg::tb_test_name, max_cycles);
      $fatal(1, "watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet ports in reset
  // ---------------------------------------------------------------------------
  // Outputs are registered, so the check starts at the second edge of reset.
  logic in_reset_q = 1'b0;

  logic [8:0] control;

  assign control = {
    axil.awready,
    axil.wready,
    axil.arready,
    axil.bvalid,
    axil.rvalid,
    ingest.tready,
    plan.tvalid,
    list.tvalid,
    irq
  };

  // Control outputs must be known from the second edge of reset on, also
  // when the design starts from random values.
  always @(posedge clk) begin
    if ((in_reset_q || sys.rst_n) && $isunknown(control)) begin
      oc_tb_pkg::tb_error("reset", $sformatf(
                          "control output unknown %s reset: aw w ar b r in pl ls irq = %b",
                          sys.rst_n ? "after" : "in",
                          control
                          ));
    end
    if (sys.rst_n) oc_tb_pkg::tb_known_checks++;
  end

  always @(posedge clk) begin
    in_reset_q <= !sys.rst_n;
    if (in_reset_q && !sys.rst_n) begin
      if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid ||
          ingest.tready || plan.tvalid || list.tvalid || irq) begin
        oc_tb_pkg::tb_error("reset", $sformatf(
                            "output active in reset: aw %b w %b ar %b b %b r %b in %b pl %b ls %b irq %b",
                            axil.awready,
                            axil.wready,
                            axil.arready,
                            axil.bvalid,
                            axil.rvalid,
                            ingest.tready,
                            plan.tvalid,
                            list.tvalid,
                            irq
                            ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    oc_tb_pkg::oc_env env;
    env = new(Terminals, sys, axil, ingest, plan, list, hub);
    oc_tb_pkg::run_test(env);
    $finish;
  end

  always @(irq) oc_tb_pkg::tb_irq = irq;

endmodule
