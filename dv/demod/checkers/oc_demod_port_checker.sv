// =============================================================================
// oc_demod_port_checker.sv : demodulator port protocol assertions
// =============================================================================

module oc_demod_port_checker
  import oc_demod_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    // Register port
    input logic [AxiAddrW-1:0] s_axil_awaddr,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [AxiDataW-1:0] s_axil_wdata,
    input logic [         3:0] s_axil_wstrb,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [AxiAddrW-1:0] s_axil_araddr,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [AxiDataW-1:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    // Inputs
    input logic [   BeatW-1:0] s_sample_tdata,
    input logic [  TuserW-1:0] s_sample_tuser,
    input logic                s_sample_tvalid,
    input logic                s_sample_tready,
    input logic [        63:0] s_list_tdata,
    input logic [CarrierW-1:0] s_list_tdest,
    input logic                s_list_tlast,
    input logic                s_list_tvalid,
    input logic                s_list_tready,
    // Outputs
    input logic [        63:0] m_burst_tdata,
    input logic [CarrierW-1:0] m_burst_tdest,
    input logic                m_burst_tlast,
    input logic                m_burst_tvalid,
    input logic                m_burst_tready,
    input logic [        63:0] m_report_tdata,
    input logic                m_report_tvalid,
    input logic                m_report_tready,
    input logic                irq
);

  // ---------------------------------------------------------------------------
  // Reset and transfer counts
  // ---------------------------------------------------------------------------
  logic       in_reset;
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;
  logic       aw_take;
  logic       w_take;
  logic       b_take;
  logic       ar_take;
  logic       r_take;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  // The reset check has no reset of its own, so it needs a known start.
  initial in_reset = 1'b0;

  always @(posedge clk) in_reset <= !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(aw_take) - 2'(b_take);
      w_open  <= w_open + 2'(w_take) - 2'(b_take);
      ar_open <= ar_open + 2'(ar_take) - 2'(r_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // From the second edge of reset on, since a source sees reset only at its
  // first edge.
  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) in_reset && !rst_n |->
      !s_sample_tready && !s_list_tready && !m_burst_tvalid && !m_report_tvalid
      && !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
      && !s_axil_rvalid && !irq)
  else $error("%m: output active in reset");

  // Only the VALID inputs, since READY may take any value in reset (AMBA AXI
  // and ACE Protocol Specification, section A3.1.2, and AXI4-Stream alike).
  a_inputs_quiet_in_reset :
  assert property (@(posedge clk) in_reset && !rst_n |->
      !s_sample_tvalid && !s_list_tvalid && !s_axil_awvalid && !s_axil_wvalid
      && !s_axil_arvalid)
  else $error("%m: input valid in reset");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_sample_tready, s_list_tready, m_burst_tvalid, m_report_tvalid, s_axil_awready,
       s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}
  ))
  else $error("%m: control output unknown");

  // ---------------------------------------------------------------------------
  // Sample input
  // ---------------------------------------------------------------------------
  a_sample_ready :
  assert property (@(posedge clk) rst_n |-> s_sample_tready)
  else $error("%m: s_sample_tready low out of reset");

  a_sample_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sample_tvalid && !s_sample_tready |=> s_sample_tvalid && $stable(
      {s_sample_tuser, s_sample_tdata}
  ))
  else $error("%m: sample beat changed before ready");

  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sample_tvalid |-> !$isunknown({s_sample_tuser, s_sample_tdata}))
  else $error("%m: sample beat unknown");

  // ---------------------------------------------------------------------------
  // List input
  // ---------------------------------------------------------------------------
  a_list_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_list_tvalid && !s_list_tready |=> s_list_tvalid && $stable(
      {s_list_tlast, s_list_tdest, s_list_tdata}
  ))
  else $error("%m: list beat changed before ready");

  a_list_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_list_tvalid |-> !$isunknown({s_list_tlast, s_list_tdest, s_list_tdata}))
  else $error("%m: list beat unknown");

  // ---------------------------------------------------------------------------
  // Burst output
  // ---------------------------------------------------------------------------
  a_burst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_burst_tvalid && !m_burst_tready |=> m_burst_tvalid && $stable(
      {m_burst_tlast, m_burst_tdest, m_burst_tdata}
  ))
  else $error("%m: burst beat changed before ready");

  a_burst_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_burst_tvalid |-> !$isunknown({m_burst_tlast, m_burst_tdest, m_burst_tdata}))
  else $error("%m: burst beat unknown");

  a_burst_last_on_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_burst_tvalid |-> m_burst_tlast == (m_burst_tdata[63:62] == KindTrailer))
  else $error("%m: TLAST %b on a beat of kind %0d", m_burst_tlast, m_burst_tdata[63:62]);

  // ---------------------------------------------------------------------------
  // Report output
  // ---------------------------------------------------------------------------
  a_report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_report_tvalid && !m_report_tready |=> m_report_tvalid && $stable(
      m_report_tdata
  ))
  else $error("%m: report changed before ready");

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_report_tvalid |-> !$isunknown(m_report_tdata))
  else $error("%m: report unknown");

  a_report_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_report_tvalid |-> m_report_tdata[63:60] == 4'd3)
  else $error("%m: report of type %0d", m_report_tdata[63:60]);

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("%m: AW changed before ready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wstrb, s_axil_wdata}
  ))
  else $error("%m: W changed before ready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("%m: AR changed before ready");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("%m: B changed before ready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ))
  else $error("%m: R changed before ready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 2'd1 && w_open <= 2'd1)
  else $error("%m: more than one write in flight");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_open == 2'd1 && w_open == 2'd1)
  else $error("%m: write response without address and data");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)
  else $error("%m: bresp %0d", s_axil_bresp);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= 2'd1)
  else $error("%m: more than one read in flight");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open == 2'd1)
  else $error("%m: read data without address");

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else $error("%m: rresp %0d", s_axil_rresp);

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> !$isunknown({s_axil_rresp, s_axil_rdata}))
  else $error("%m: read data unknown");

endmodule
