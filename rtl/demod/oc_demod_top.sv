// =============================================================================
// oc_demod_top.sv : multi-carrier burst demodulator, one beam
// =============================================================================

module oc_demod_top
  import oc_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [AxiAddrW-1:0] s_axil_awaddr,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [AxiDataW-1:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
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

    // Samples
    input  logic [ BeatW-1:0] s_sample_tdata,
    input  logic [TuserW-1:0] s_sample_tuser,
    input  logic              s_sample_tvalid,
    output logic              s_sample_tready,

    // Burst lists
    input  logic [        63:0] s_list_tdata,
    input  logic [CarrierW-1:0] s_list_tdest,
    input  logic                s_list_tlast,
    input  logic                s_list_tvalid,
    output logic                s_list_tready,

    // Bursts
    output logic [        63:0] m_burst_tdata,
    output logic [CarrierW-1:0] m_burst_tdest,
    output logic                m_burst_tlast,
    output logic                m_burst_tvalid,
    input  logic                m_burst_tready,

    // Reports
    output logic [63:0] m_report_tdata,
    output logic        m_report_tvalid,
    input  logic        m_report_tready,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  oc_demod_cfg_if settings ();
  oc_demod_modcod_if modcod ();
  oc_demod_lookup_if lookup ();
  oc_demod_side_if side ();
  oc_demod_region_if region ();
  oc_demod_window_if window ();
  oc_demod_estimate_if estimate ();
  oc_demod_ring_read_if uw_read ();
  oc_demod_ring_read_if track_read ();
  oc_demod_stream_if symbols ();
  oc_demod_stream_if beats ();
  oc_demod_event_if plan_events ();
  oc_demod_event_if ingest_events ();
  oc_demod_event_if out_events ();
  oc_demod_ref_if plan_refs ();
  oc_demod_ref_if ingest_refs ();
  oc_demod_ref_if out_refs ();

  logic                 input_seen;
  logic                 cur_valid;
  logic [   SfTagW-1:0] cur_sf;
  logic                 ring_write;
  logic [ CarrierW-1:0] ring_carrier;
  logic [RingAddrW-1:0] ring_addr;
  logic [    BeatW-1:0] ring_data;
  logic                 reserve;
  logic                 reserve_grant;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  oc_demod_regs u_regs (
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
      .settings      (settings),
      .modcod        (modcod),
      .plan_events   (plan_events),
      .ingest_events (ingest_events),
      .out_events    (out_events),
      .plan_refs     (plan_refs),
      .ingest_refs   (ingest_refs),
      .out_refs      (out_refs),
      .input_seen    (input_seen),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Burst table
  // ---------------------------------------------------------------------------
  oc_demod_plan u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_list_tdata (s_list_tdata),
      .s_list_tdest (s_list_tdest),
      .s_list_tlast (s_list_tlast),
      .s_list_tvalid(s_list_tvalid),
      .s_list_tready(s_list_tready),
      .settings     (settings),
      .lookup       (lookup),
      .side         (side),
      .refs         (plan_refs),
      .events       (plan_events)
  );

  // ---------------------------------------------------------------------------
  // Sample intake and rings
  // ---------------------------------------------------------------------------
  oc_demod_ingest u_ingest (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_sample_tdata (s_sample_tdata),
      .s_sample_tuser (s_sample_tuser),
      .s_sample_tvalid(s_sample_tvalid),
      .s_sample_tready(s_sample_tready),
      .settings       (settings),
      .lookup         (lookup),
      .region         (region),
      .window         (window),
      .events         (ingest_events),
      .refs           (ingest_refs),
      .ring_write     (ring_write),
      .ring_carrier   (ring_carrier),
      .ring_addr      (ring_addr),
      .ring_data      (ring_data),
      .reserve        (reserve),
      .reserve_grant  (reserve_grant),
      .input_seen     (input_seen),
      .cur_valid      (cur_valid),
      .cur_sf         (cur_sf)
  );

  oc_demod_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (ring_write),
      .write_carrier(ring_carrier),
      .write_addr   (ring_addr),
      .write_data   (ring_data),
      .uw_read      (uw_read),
      .track_read   (track_read)
  );

  // ---------------------------------------------------------------------------
  // UW search
  // ---------------------------------------------------------------------------
  oc_demod_uw u_uw (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (settings),
      .region  (region),
      .ring    (uw_read),
      .estimate(estimate)
  );

  // ---------------------------------------------------------------------------
  // Symbol pipeline and demapper
  // ---------------------------------------------------------------------------
  oc_demod_track u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (settings),
      .estimate (estimate),
      .window   (window),
      .ring     (track_read),
      .stream   (symbols),
      .cur_valid(cur_valid),
      .cur_sf   (cur_sf)
  );

  oc_demod_demap u_demap (
      .clk   (clk),
      .rst_n (rst_n),
      .sink  (symbols),
      .modcod(modcod),
      .source(beats)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  oc_demod_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve        (reserve),
      .reserve_grant  (reserve_grant),
      .stream         (beats),
      .side           (side),
      .events         (out_events),
      .refs           (out_refs),
      .m_burst_tdata  (m_burst_tdata),
      .m_burst_tdest  (m_burst_tdest),
      .m_burst_tlast  (m_burst_tlast),
      .m_burst_tvalid (m_burst_tvalid),
      .m_burst_tready (m_burst_tready),
      .m_report_tdata (m_report_tdata),
      .m_report_tvalid(m_report_tvalid),
      .m_report_tready(m_report_tready)
  );

endmodule
