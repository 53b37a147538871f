// =============================================================================
// oc_demod_uw_checker.sv : UW engine handshake and estimate assertions
// =============================================================================

module oc_demod_uw_checker
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // Regions
    input logic                         region_valid,
    input logic                         region_ready,
    input logic        [  CarrierW-1:0] region_carrier,
    input logic        [    CountW-1:0] region_base,
    input logic        [   WindowW-1:0] region_window,
    input logic                         region_skip,
    input burst_t                       region_burst,
    input logic                         done,
    input logic        [  CarrierW-1:0] done_carrier,
    input logic                         done_detected,
    // Ring reads
    input logic                         ring_valid,
    input logic                         ring_ready,
    input logic        [  CarrierW-1:0] ring_carrier,
    input logic        [ RingAddrW-1:0] ring_addr,
    input logic                         ring_rsp_valid,
    input logic        [           1:0] tag_valid,
    // Estimate array
    input logic        [  Carriers-1:0] entry_ready,
    input logic                         write,
    input logic        [  CarrierW-1:0] write_carrier,
    input logic                         take,
    input logic        [  CarrierW-1:0] take_carrier,
    // Pipeline spacing
    input logic                         load,
    input logic                         emitting,
    input logic                         result_valid,
    input logic                         side_push,
    input logic                         side_ready,
    input logic                         side_pop,
    input logic                         side_valid,
    input logic                         early_push,
    input logic                         early_ready,
    input logic                         early_valid,
    input logic                         pulse_read,
    // Detection and metric held for the timing fraction
    input logic                         metric_write,
    input logic                         hold_take,
    input logic                         hold_use,
    // Timing fraction
    input logic signed [       MuW-1:0] mu,
    input logic        [CandidateW-1:0] mu_position,
    input logic        [   WindowW-1:0] mu_window
);

  localparam int unsigned ResultHold = 8;

  // ---------------------------------------------------------------------------
  // Shadow of open regions
  // ---------------------------------------------------------------------------
  logic        [Carriers-1:0] open;
  logic                       accept;
  logic                       settled;
  int unsigned                since_result;

  assign accept = region_valid && region_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open         <= '0;
      settled      <= 1'b0;
      since_result <= ResultHold;
    end else begin
      settled <= 1'b1;
      if (accept) begin
        open[region_carrier] <= 1'b1;
      end
      if (done) begin
        open[done_carrier] <= 1'b0;
      end
      if (result_valid) begin
        since_result <= 1;
      end else if (since_result < ResultHold) begin
        since_result <= since_result + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region handshake
  // ---------------------------------------------------------------------------
  a_region_hold :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      region_valid && !region_ready
  ) |-> region_valid && $stable(
      {region_carrier, region_base, region_window, region_skip, region_burst}
  ))
  else $error("region dropped or changed while waiting");

  a_region_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({region_valid, done}))
  else $error("region valid or done unknown");

  // The queue's carrier may be unknown while it is not valid, and so may ready
  a_region_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) region_valid |-> !$isunknown(region_ready))
  else $error("region ready unknown while valid");

  a_region_carrier_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !open[region_carrier] &&
      !entry_ready[region_carrier])
  else $error("region of carrier %0d taken while its last one is open", $sampled(region_carrier));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> open[done_carrier])
  else $error("done for carrier %0d without an open region", $sampled(done_carrier));

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(
      {done_carrier, done_detected}
  ))
  else $error("done carrier or result unknown");

  a_done_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) done == write && (!done ||
      done_carrier == write_carrier))
  else $error("done and estimate write differ");

  // ---------------------------------------------------------------------------
  // Ring reads
  // ---------------------------------------------------------------------------
  a_ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      ring_valid && !ring_ready
  ) |-> ring_valid && $stable(
      {ring_carrier, ring_addr}
  ))
  else $error("ring request dropped or changed while waiting");

  a_ring_response :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rsp_valid == tag_valid[1])
  else $error("ring response not two cycles after its request");

  // ---------------------------------------------------------------------------
  // Estimate valid bits
  // ---------------------------------------------------------------------------
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !entry_ready[write_carrier])
  else $error("estimate of carrier %0d written over before it was taken", $sampled(write_carrier));

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> entry_ready[take_carrier])
  else $error("take of carrier %0d with no estimate", $sampled(take_carrier));

  for (genvar carrier = 0; carrier < Carriers; carrier++) begin : g_carrier
    a_set_by_write :
    assert property (@(posedge clk) disable iff (!rst_n) settled && $rose(
        entry_ready[carrier]
    ) |-> $past(
        write && write_carrier == CarrierW'(carrier)
    ))
    else $error("estimate of carrier %0d set without a write", carrier);

    a_cleared_by_take :
    assert property (@(posedge clk) disable iff (!rst_n) settled && $fell(
        entry_ready[carrier]
    ) |-> $past(
        take && take_carrier == CarrierW'(carrier)
    ))
    else $error("estimate of carrier %0d cleared without a take", carrier);
  end

  a_reset_clears :
  assert property (@(posedge clk) !rst_n |=> entry_ready == '0 && !done && !region_ready)
  else $error("estimate ready, done or region ready after a reset cycle");

  // ---------------------------------------------------------------------------
  // Pipeline spacing
  // ---------------------------------------------------------------------------
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !emitting)
  else $error("snapshot loaded while the previous region is still scanned");

  a_result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> since_result >= ResultHold)
  else $error("search results closer than %0d cycles", ResultHold);

  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n) side_push |-> side_ready)
  else $error("region side FIFO full at a read start");

  a_side_order :
  assert property (@(posedge clk) disable iff (!rst_n) side_pop |-> side_valid)
  else $error("estimate written with no region side data");

  a_early_room :
  assert property (@(posedge clk) disable iff (!rst_n) early_push |-> early_ready)
  else $error("early result FIFO full");

  a_early_order :
  assert property (@(posedge clk) disable iff (!rst_n) side_pop |-> early_valid)
  else $error("estimate written with no early results");

  a_pulse_order :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_read |-> early_valid)
  else $error("gain scaled with no early results");

  // ---------------------------------------------------------------------------
  // Held detection and metric
  // ---------------------------------------------------------------------------
  // Every region's metric is held once before the next one is written, and
  // used once by its timing fraction before the next hold.
  logic written;
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
      held    <= 1'b0;
    end else begin
      if (metric_write) begin
        written <= 1'b1;
      end else if (hold_take) begin
        written <= 1'b0;
      end
      if (hold_take) begin
        held <= 1'b1;
      end else if (hold_use) begin
        held <= 1'b0;
      end
    end
  end

  a_metric_taken :
  assert property (@(posedge clk) disable iff (!rst_n) metric_write |-> !written)
  else $error("metric written over one that was not held");

  a_hold_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> written && !metric_write)
  else $error("detection and metric held with no new result");

  a_hold_used :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> !held)
  else $error("held detection and metric replaced before their timing fraction");

  a_hold_ready :
  assert property (@(posedge clk) disable iff (!rst_n) hold_use |-> held && !hold_take)
  else $error("timing fraction with no held detection and metric");

  // ---------------------------------------------------------------------------
  // Timing fraction
  // ---------------------------------------------------------------------------
  a_mu_range :
  assert property (@(posedge clk) disable iff (!rst_n) hold_use |-> mu >= -8 && mu <= 8)
  else $error("timing fraction %0d beyond half a sample", mu);

  a_mu_single :
  assert property (@(posedge clk) disable iff (!rst_n) hold_use && mu_window == '0 |-> mu == '0)
  else $error("timing fraction %0d with a single candidate", mu);

  // A burst just inside either edge of the search moves off the edge candidate
  c_mu_first :
  cover property (@(posedge clk) disable iff (!rst_n)
    hold_use && mu_window != '0 && mu_position == '0 && mu > 0);

  c_mu_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    hold_use && mu_window != '0 && mu_position == CandidateW'(4 * mu_window) && mu < 0);

endmodule
