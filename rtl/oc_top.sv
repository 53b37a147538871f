// =============================================================================
// oc_top.sv : burst time plan scheduler, one beam
// =============================================================================

module oc_top
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input  logic                clk,
    input  logic                rst_n,

    // Register port
    input  logic [AxiAddrW-1:0] s_axil_awaddr,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [AxiDataW-1:0] s_axil_wdata,
    input  logic [3:0]          s_axil_wstrb,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [1:0]          s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [AxiAddrW-1:0] s_axil_araddr,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [AxiDataW-1:0] s_axil_rdata,
    output logic [1:0]          s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,

    // Ingest stream
    input  logic [IngestW-1:0]  s_ingest_tdata,
    input  logic                s_ingest_tvalid,
    output logic                s_ingest_tready,

    // Plan stream
    output logic [PlanW-1:0]    m_plan_tdata,
    output logic                m_plan_tvalid,
    input  logic                m_plan_tready,
    output logic                m_plan_tlast,

    // Burst-list stream
    output logic [ListW-1:0]    m_list_tdata,
    output logic [CarrierW-1:0] m_list_tdest,
    output logic                m_list_tvalid,
    input  logic                m_list_tready,
    output logic                m_list_tlast,

    // Hub time
    input  logic                hub_tick,
    input  logic                hub_sf_sync,
    input  logic [SfW-1:0]      hub_sf_number,

    output logic                irq
);

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  oc_tables_if    tables ();
  oc_commit_if    commit ();
  oc_termcmd_if   termcmd ();
  oc_esn0_if      esn0 ();
  oc_scan_if      scan ();
  oc_burst_if     burst ();
  oc_planwr_if    planwr ();
  oc_plan_ctrl_if plan ();
  oc_event_if     events ();

  // ---------------------------------------------------------------------------
  // Command queue and tables
  // ---------------------------------------------------------------------------
  oc_cmd #(
      .Terminals(Terminals)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .tables        (tables.cmd),
      .commit        (commit.cmd),
      .termcmd       (termcmd.cmd),
      .plan          (plan.cmd),
      .events        (events.cmd),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Terminal store
  // ---------------------------------------------------------------------------
  oc_term #(
      .Terminals(Terminals)
  ) u_term (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ingest_tdata (s_ingest_tdata),
      .s_ingest_tvalid(s_ingest_tvalid),
      .s_ingest_tready(s_ingest_tready),
      .termcmd        (termcmd.term),
      .esn0           (esn0.term),
      .scan           (scan.term),
      .plan           (plan.term),
      .tables         (tables.user),
      .events         (events.term)
  );

  // ---------------------------------------------------------------------------
  // MODCOD assignment
  // ---------------------------------------------------------------------------
  oc_mcs #(
      .Terminals(Terminals)
  ) u_mcs (
      .clk   (clk),
      .rst_n (rst_n),
      .esn0  (esn0.mcs),
      .scan  (scan.mcs),
      .tables(tables.user),
      .events(events.mcs)
  );

  // ---------------------------------------------------------------------------
  // Demand allocator
  // ---------------------------------------------------------------------------
  oc_alloc #(
      .Terminals(Terminals)
  ) u_alloc (
      .clk   (clk),
      .rst_n (rst_n),
      .scan  (scan.alloc),
      .burst (burst.alloc),
      .plan  (plan.alloc),
      .tables(tables.user),
      .events(events.alloc)
  );

  // ---------------------------------------------------------------------------
  // Burst placer
  // ---------------------------------------------------------------------------
  oc_place u_place (
      .clk   (clk),
      .rst_n (rst_n),
      .burst (burst.place),
      .planwr(planwr.place),
      .plan  (plan.place),
      .tables(tables.user)
  );

  // ---------------------------------------------------------------------------
  // Superframe sequencer
  // ---------------------------------------------------------------------------
  oc_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .hub_tick     (hub_tick),
      .hub_sf_sync  (hub_sf_sync),
      .hub_sf_number(hub_sf_number),
      .plan         (plan.seq),
      .commit       (commit.seq),
      .tables       (tables.user),
      .events       (events.seq)
  );

  // ---------------------------------------------------------------------------
  // Plan writer
  // ---------------------------------------------------------------------------
  oc_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_plan_tdata (m_plan_tdata),
      .m_plan_tvalid(m_plan_tvalid),
      .m_plan_tready(m_plan_tready),
      .m_plan_tlast (m_plan_tlast),
      .m_list_tdata (m_list_tdata),
      .m_list_tdest (m_list_tdest),
      .m_list_tvalid(m_list_tvalid),
      .m_list_tready(m_list_tready),
      .m_list_tlast (m_list_tlast),
      .planwr       (planwr.out),
      .plan         (plan.out),
      .events       (events.out)
  );

endmodule
