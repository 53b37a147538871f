// =============================================================================
// oc_mcs.sv : MODCOD assignment
// =============================================================================

module oc_mcs
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input logic             clk,
    input logic             rst_n,
          oc_esn0_if.mcs    esn0,
          oc_scan_if.mcs    scan,
          oc_tables_if.user tables,
          oc_event_if.mcs   events
);

  // The pipeline never stalls. A snapshot is taken only while the demand
  // FIFO has room for it and for every record still in the pipeline.
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  typedef logic [FifoCountW-1:0] credit_t;

  // ---------------------------------------------------------------------------
  // Snapshot intake
  // ---------------------------------------------------------------------------
  logic      alive;
  logic      lookup_ready;
  logic      snap_fire;
  credit_t   in_flight;
  credit_t   fifo_count;
  logic      push;
  logic      lookup_valid_1;
  logic      lookup_valid_2;
  snapshot_t lookup_snap_1;
  snapshot_t lookup_snap_2;
  esn0_t     held;

  assign scan.snap_ready = alive && lookup_ready &&
      ((FifoCountW + 1)'(in_flight) + (FifoCountW + 1)'(fifo_count) < (FifoCountW + 1)'(FifoDepth));
  assign snap_fire = scan.snap_valid && scan.snap_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive          <= 1'b0;
      in_flight      <= '0;
      lookup_valid_1 <= 1'b0;
      lookup_valid_2 <= 1'b0;
    end else begin
      alive          <= 1'b1;
      in_flight      <= in_flight + credit_t'(snap_fire) - credit_t'(push);
      lookup_valid_1 <= snap_fire;
      lookup_valid_2 <= lookup_valid_1;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_fire) begin
      lookup_snap_1 <= scan.snap;
    end
    if (lookup_valid_1) begin
      lookup_snap_2 <= lookup_snap_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Es/N0 store
  // ---------------------------------------------------------------------------
  oc_mcs_store #(
      .Terminals(Terminals)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .smooth_shift(tables.cfg.smooth_shift),
      .hyst_n      (tables.cfg.hyst_n),
      .esn0_init   (tables.cfg.esn0_init),
      .report_valid(esn0.valid),
      .report_ready(esn0.ready),
      .report_init (esn0.init),
      .report_tid  (esn0.tid),
      .report_class(esn0.report_class),
      .report_value(esn0.value),
      .scan_waiting(scan.snap_valid),
      .lookup_ready(lookup_ready),
      .lookup_valid(snap_fire),
      .lookup_tid  (scan.snap.tid),
      .lookup_held (held)
  );

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  logic     decide_valid;
  demand_t  decide_dem;
  logic     decide_served;
  modcod_t  decide_modcod;
  payload_t decide_payload;
  rate_t    decide_cra_kbps;
  rate_t    decide_rbdc_kbps;

  oc_mcs_decide u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .carrier_enable (tables.carrier_enable),
      .carrier_class  (tables.carrier_class),
      .modcod_esn0_req(tables.modcod_esn0_req),
      .modcod_payload (tables.modcod_payload),
      .margin         (tables.cfg.margin),
      .in_valid       (lookup_valid_2),
      .in_snap        (lookup_snap_2),
      .in_held        (held),
      .out_valid      (decide_valid),
      .out_dem        (decide_dem),
      .out_served     (decide_served),
      .out_modcod     (decide_modcod),
      .out_payload    (decide_payload),
      .out_cra_kbps   (decide_cra_kbps),
      .out_rbdc_kbps  (decide_rbdc_kbps)
  );

  // ---------------------------------------------------------------------------
  // Burst counts
  // ---------------------------------------------------------------------------
  demand_t finished_dem;

  oc_mcs_bursts u_bursts (
      .clk         (clk),
      .rst_n       (rst_n),
      .modcod_recip(tables.modcod_recip),
      .in_valid    (decide_valid),
      .in_dem      (decide_dem),
      .in_served   (decide_served),
      .in_modcod   (decide_modcod),
      .in_payload  (decide_payload),
      .in_cra_kbps (decide_cra_kbps),
      .in_rbdc_kbps(decide_rbdc_kbps),
      .out_valid   (push),
      .out_dem     (finished_dem)
  );

  // ---------------------------------------------------------------------------
  // Demand FIFO
  // ---------------------------------------------------------------------------
  // The credit check keeps the FIFO from overflowing, so in_ready is not
  // needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  oc_fifo #(
      .Width($bits(demand_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (finished_dem),
      .out_valid(scan.dem_valid),
      .out_ready(scan.dem_ready),
      .out_data (scan.dem),
      .count    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.no_usable_class <= 1'b0;
    end else begin
      events.no_usable_class <= push && finished_dem.present && finished_dem.no_usable;
    end
  end

endmodule
