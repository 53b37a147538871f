// =============================================================================
// tb_demod_top.sv : top-level testbench of oc_demod_top
// =============================================================================

module tb_demod_top;
  import oc_demod_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and bundles
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #5 clk = ~clk;

  oc_demod_sys_tb_if sys (.clk(clk));

  oc_demod_axil_tb_if axil (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_demod_sample_tb_if sample (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_demod_list_tb_if list (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_demod_burst_tb_if burst (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  oc_demod_report_tb_if report (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic irq;

  oc_demod_top u_dut (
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
      .s_sample_tdata (sample.tdata),
      .s_sample_tuser (sample.tuser),
      .s_sample_tvalid(sample.tvalid),
      .s_sample_tready(sample.tready),
      .s_list_tdata   (list.tdata),
      .s_list_tdest   (list.tdest),
      .s_list_tlast   (list.tlast),
      .s_list_tvalid  (list.tvalid),
      .s_list_tready  (list.tready),
      .m_burst_tdata  (burst.tdata),
      .m_burst_tdest  (burst.tdest),
      .m_burst_tlast  (burst.tlast),
      .m_burst_tvalid (burst.tvalid),
      .m_burst_tready (burst.tready),
      .m_report_tdata (report.tdata),
      .m_report_tvalid(report.tvalid),
      .m_report_tready(report.tready),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (sys.cycle >= oc_demod_tb_pkg::tb_max_cycles) begin
      $display("FAIL %s watchdog: no end after %0d cycles", oc_demod_tb_pkg::tb_test_name,
               oc_demod_tb_pkg::tb_max_cycles);
      $fatal(1, "watchdog expired");
    end
  end

  always @(irq) oc_demod_tb_pkg::tb_irq = irq;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    oc_demod_tb_pkg::oc_demod_env env;
    env = new(sys, axil, list, sample, burst, report);
    oc_demod_tb_pkg::run_test(env);
    $finish;
  end

endmodule
