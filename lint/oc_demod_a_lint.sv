// =============================================================================
// oc_demod_a_lint.sv : lint harness of the register block and the burst plan
// =============================================================================

// Until oc_demod_top exists, this top gives the units of the register block
// and the burst plan their interfaces, with every input from a port, so that
// both linters see them as they will be wired: the plan's events, references
// and settings go to the register block, the rest come from ports.
module oc_demod_a_lint
  import oc_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    input  logic [        63:0] s_list_tdata,
    input  logic [CarrierW-1:0] s_list_tdest,
    input  logic                s_list_tlast,
    input  logic                s_list_tvalid,
    output logic                s_list_tready,

    // Settings as a unit sees them
    output config_t                  cfg_value,
    output logic    [           1:0] cfg_bank_valid,
    output logic    [2*EpochW-1:0]   cfg_bank_first,

    // Demapper side of the MODCOD read
    input  logic                 modcod_bank,
    input  logic [  ModcodW-1:0] modcod_index,
    output modcod_entry_t        modcod_entry,

    // Ingest and output events and references
    input logic [Counters-1:0] ingest_count,
    input logic [Counters-1:0] out_count,
    input logic                ingest_take,
    input logic                ingest_take_bank,
    input logic                ingest_release,
    input logic                ingest_release_bank,
    input logic                out_take,
    input logic                out_take_bank,
    input logic                out_release,
    input logic                out_release_bank,
    input logic                input_seen,

    // Ingest side of the lookups
    input  logic                cur_valid,
    input  logic [  SfTagW-1:0] cur_sf,
    input  logic                info_valid,
    input  logic [  SfTagW-1:0] info_sf,
    input  logic [CarrierW-1:0] info_carrier,
    output logic                info_present,
    output logic [  ClassW-1:0] info_class,
    input  logic                req_valid,
    output logic                req_ready,
    input  logic [  SfTagW-1:0] req_sf,
    input  logic [CarrierW-1:0] req_carrier,
    input  logic [   SlotW-1:0] req_slot,
    output logic                rsp_valid,
    output logic                rsp_hit,
    output burst_t              rsp_burst,

    // Output side of the side bursts
    output logic                side_valid,
    input  logic                side_ready,
    output logic [CarrierW-1:0] side_carrier,
    output burst_t              side_burst,

    output logic irq
);

  oc_demod_cfg_if    settings ();
  oc_demod_modcod_if modcod ();
  oc_demod_event_if  plan_events ();
  oc_demod_event_if  ingest_events ();
  oc_demod_event_if  out_events ();
  oc_demod_ref_if    plan_refs ();
  oc_demod_ref_if    ingest_refs ();
  oc_demod_ref_if    out_refs ();
  oc_demod_lookup_if lookup ();
  oc_demod_side_if   side ();

  assign cfg_value             = settings.cfg;
  assign cfg_bank_valid        = settings.bank_valid;
  assign cfg_bank_first        = {settings.bank_first[1], settings.bank_first[0]};
  assign modcod.bank           = modcod_bank;
  assign modcod.index          = modcod_index;
  assign modcod_entry          = modcod.entry;
  assign ingest_events.count   = ingest_count;
  assign out_events.count      = out_count;
  assign ingest_refs.take         = ingest_take;
  assign ingest_refs.take_bank    = ingest_take_bank;
  assign ingest_refs.release_ref  = ingest_release;
  assign ingest_refs.release_bank = ingest_release_bank;
  assign out_refs.take            = out_take;
  assign out_refs.take_bank       = out_take_bank;
  assign out_refs.release_ref     = out_release;
  assign out_refs.release_bank    = out_release_bank;

  assign lookup.cur_valid    = cur_valid;
  assign lookup.cur_sf       = cur_sf;
  assign lookup.info_valid   = info_valid;
  assign lookup.info_sf      = info_sf;
  assign lookup.info_carrier = info_carrier;
  assign info_present        = lookup.info_present;
  assign info_class          = lookup.info_class;
  assign lookup.req_valid    = req_valid;
  assign req_ready           = lookup.req_ready;
  assign lookup.req_sf       = req_sf;
  assign lookup.req_carrier  = req_carrier;
  assign lookup.req_slot     = req_slot;
  assign rsp_valid           = lookup.rsp_valid;
  assign rsp_hit             = lookup.rsp_hit;
  assign rsp_burst           = lookup.rsp_burst;

  assign side_valid   = side.valid;
  assign side.ready   = side_ready;
  assign side_carrier = side.carrier;
  assign side_burst   = side.burst;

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

  oc_demod_plan u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_list_tdata (s_list_tdata),
      .s_list_tdest (s_list_tdest),
      .s_list_tlast (s_list_tlast),
      .s_list_tvalid(s_list_tvalid),
      .s_list_tready(s_list_tready),
      .settings     (settings.unit),
      .lookup       (lookup.plan),
      .side         (side.source),
      .refs         (plan_refs.source),
      .events       (plan_events.source)
  );

endmodule
