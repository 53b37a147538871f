// =============================================================================
// oc_demod_d_lint.sv : lint harness of the symbol pipeline and demapper
// =============================================================================

// Until oc_demod_top exists, this top gives the symbol pipeline and the
// demapper their interfaces, with every input from a port and the pipeline's
// items going to the demapper, as they will be wired.
module oc_demod_d_lint
  import oc_demod_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  config_t                       cfg_value,
    // UW engine's estimate array
    input  logic          [ Carriers-1:0] estimate_ready,
    output logic          [ CarrierW-1:0] estimate_rd_carrier,
    input  burst_t                        estimate_rd_burst,
    input  estimate_t                     estimate_rd_estimate,
    input  logic                          estimate_rd_searched,
    input  logic          [   CountW-1:0] estimate_rd_base,
    output logic                          estimate_take,
    output logic          [ CarrierW-1:0] estimate_take_carrier,
    // Ingest's window progress
    input  logic          [   CountW-1:0] window_stored        [Carriers],
    input  logic                          window_end_valid,
    input  logic          [ CarrierW-1:0] window_end_carrier,
    input  logic          [   CountW-1:0] window_end_count,
    input  logic          [  StatusW-1:0] window_end_status,
    output logic          [   CountW-1:0] window_tail          [Carriers],
    // Ring read port
    output logic                          ring_valid,
    input  logic                          ring_ready,
    output logic          [ CarrierW-1:0] ring_carrier,
    output logic          [RingAddrW-1:0] ring_addr,
    input  logic                          ring_rsp_valid,
    input  logic          [    BeatW-1:0] ring_data,
    input  logic          [    BeatW-1:0] ring_data_next,
    input  logic                          cur_valid,
    input  logic          [   SfTagW-1:0] cur_sf,
    // MODCOD entry
    output logic                          modcod_bank,
    output logic          [  ModcodW-1:0] modcod_index,
    input  modcod_entry_t                 modcod_entry,
    // Items to the output
    output logic                          out_valid,
    output beat_kind_e                    out_kind,
    output logic          [ CarrierW-1:0] out_carrier,
    output logic          [         63:0] out_beat,
    output logic                          out_bank,
    output logic          [     TidW-1:0] out_tid,
    output logic          [   ClassW-1:0] out_class,
    output logic          [  StatusW-1:0] out_status,
    output logic          [    Db16W-1:0] out_esn0,
    // Settings that other units read
    output config_t                       settings_value,
    output logic          [          1:0] settings_bank_valid,
    output logic          [ 2*EpochW-1:0] settings_bank_first,
    output logic                          ring_rsp_seen,
    output logic          [    BeatW-1:0] ring_data_next_seen
);

  oc_demod_cfg_if settings ();
  oc_demod_estimate_if estimate ();
  oc_demod_window_if window ();
  oc_demod_ring_read_if ring ();
  oc_demod_stream_if symbols ();
  oc_demod_stream_if llrs ();
  oc_demod_modcod_if modcod ();

  // ===========================================================================
  // Port wiring
  // ===========================================================================
  assign settings.cfg          = cfg_value;
  assign settings.bank_valid   = '0;
  assign settings.bank_first   = '{default: '0};

  assign estimate.ready        = estimate_ready;
  assign estimate.rd_burst     = estimate_rd_burst;
  assign estimate.rd_estimate  = estimate_rd_estimate;
  assign estimate.rd_searched  = estimate_rd_searched;
  assign estimate.rd_base      = estimate_rd_base;
  assign estimate_rd_carrier   = estimate.rd_carrier;
  assign estimate_take         = estimate.take;
  assign estimate_take_carrier = estimate.take_carrier;

  assign window.stored         = window_stored;
  assign window.end_valid      = window_end_valid;
  assign window.end_carrier    = window_end_carrier;
  assign window.end_count      = window_end_count;
  assign window.end_status     = window_end_status;
  assign window_tail           = window.tail;

  assign ring.ready            = ring_ready;
  assign ring.rsp_valid        = ring_rsp_valid;
  assign ring.data             = ring_data;
  assign ring.data_next        = ring_data_next;
  assign ring_valid            = ring.valid;
  assign ring_rsp_seen         = ring.rsp_valid;
  assign ring_data_next_seen   = ring.data_next;
  assign settings_value        = settings.cfg;
  assign settings_bank_valid   = settings.bank_valid;
  assign settings_bank_first   = {settings.bank_first[1], settings.bank_first[0]};
  assign ring_carrier          = ring.carrier;
  assign ring_addr             = ring.addr;

  assign modcod.entry          = modcod_entry;
  assign modcod_bank           = modcod.bank;
  assign modcod_index          = modcod.index;

  assign out_valid             = llrs.valid;
  assign out_kind              = llrs.kind;
  assign out_carrier           = llrs.carrier;
  assign out_beat              = llrs.beat;
  assign out_bank              = llrs.bank;
  assign out_tid               = llrs.tid;
  assign out_class             = llrs.class_id;
  assign out_status            = llrs.status;
  assign out_esn0              = llrs.esn0;

  // ===========================================================================
  // Units
  // ===========================================================================
  oc_demod_track u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (settings.unit),
      .estimate (estimate.pipeline),
      .window   (window.pipeline),
      .ring     (ring.reader),
      .cur_valid(cur_valid),
      .cur_sf   (cur_sf),
      .stream   (symbols.source)
  );

  oc_demod_demap u_demap (
      .clk   (clk),
      .rst_n (rst_n),
      .sink  (symbols.sink),
      .modcod(modcod.user),
      .source(llrs.source)
  );

endmodule
