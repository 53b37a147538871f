// =============================================================================
// oc_demod_track_checker.sv : symbol pipeline assertions
// =============================================================================

module oc_demod_track_checker
  import oc_demod_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // Per-symbol state arrays
    input logic                      beat_read,
    input logic       [CarrierW-1:0] beat_read_carrier,
    input logic                      beat_write,
    input logic       [CarrierW-1:0] beat_write_carrier,
    input logic                      pilot_read,
    input logic       [CarrierW-1:0] pilot_read_carrier,
    input logic                      pilot_write,
    input logic       [CarrierW-1:0] pilot_write_carrier,
    // NCO writers
    input logic                      nco_step,
    input logic                      nco_load,
    input logic       [CarrierW-1:0] nco_carrier,
    input logic                      loop_update,
    input logic       [CarrierW-1:0] loop_carrier,
    // Ring reads against window progress
    input logic                      ring_valid,
    input logic                      ring_ready,
    input logic       [CarrierW-1:0] ring_carrier,
    input logic       [  CountW-1:0] request_tail,
    input logic       [  CountW-1:0] stored             [Carriers],
    input logic       [         1:0] end_fill           [Carriers],
    input logic       [  CountW-1:0] end_count          [Carriers][2],
    input logic       [Carriers-1:0] held,
    input logic       [Carriers-1:0] holding,
    input logic       [Carriers-1:0] end_take,
    // Takes and items
    input logic       [Carriers-1:0] ready,
    input logic                      take,
    input logic       [CarrierW-1:0] take_carrier,
    input logic                      item_valid,
    input beat_kind_e                item_kind,
    input logic       [CarrierW-1:0] item_carrier
);

  localparam int unsigned RingBeats = 128;
  localparam int unsigned ItemsAhead = 16;

  typedef enum logic [1:0] {
    GroupClosed,
    GroupHeader,
    GroupOpen
  } group_e;

  logic accept;
  logic [CountW-1:0] waiting;
  logic [CountW-1:0] to_end;

  assign accept  = ring_valid && ring_ready;
  assign waiting = stored[ring_carrier] - request_tail;
  assign to_end  = end_count[ring_carrier][0] - request_tail;

  // ===========================================================================
  // State arrays and NCO
  // ===========================================================================
  // A read in the cycle of a write to the same word would return the old word
  a_beat_state_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(beat_read && beat_write && beat_read_carrier == beat_write_carrier))
  else $error("beat state of carrier %0d read while written", $sampled(beat_read_carrier));

  a_pilot_state_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pilot_read && pilot_write && pilot_read_carrier == pilot_write_carrier))
  else $error("pilot sums of carrier %0d read while written", $sampled(pilot_read_carrier));

  a_state_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({beat_write, pilot_write}))
  else $error("state array write enable unknown");

  a_nco_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((nco_step || nco_load) && loop_update && nco_carrier == loop_carrier))
  else $error("NCO of carrier %0d written by the pipeline and the loop", $sampled(nco_carrier));

  // ===========================================================================
  // Ring reads
  // ===========================================================================
  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (waiting != '0) && !waiting[CountW-1])
  else
    $error(
        "carrier %0d read of beat %0d, %0d stored",
        $sampled(
            ring_carrier
        ),
        $sampled(
            request_tail
        ),
        $sampled(
            stored[ring_carrier]
        )
    );

  a_read_kept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> waiting <= CountW'(RingBeats))
  else
    $error(
        "carrier %0d read of beat %0d already written over",
        $sampled(
            ring_carrier
        ),
        $sampled(
            request_tail
        )
    );

  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && end_fill[ring_carrier] != 2'd0 |-> (to_end != '0) && !to_end[CountW-1])
  else
    $error(
        "carrier %0d read of beat %0d at or past its window end %0d",
        $sampled(
            ring_carrier
        ),
        $sampled(
            request_tail
        ),
        $sampled(
            end_count[ring_carrier][0]
        )
    );

  a_read_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !held[ring_carrier])
  else $error("carrier %0d read while its pilot loop update is pending", $sampled(ring_carrier));

  // ===========================================================================
  // Window ends and takes
  // ===========================================================================
  for (genvar c = 0; c < Carriers; c++) begin : g_ends
    a_end_queue :
    assert property (@(posedge clk) disable iff (!rst_n) end_fill[c] <= 2'd2)
    else $error("carrier %0d has more than two window ends queued", c);
  end

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready[take_carrier])
  else $error("carrier %0d taken without an estimate", $sampled(take_carrier));

  // The ingest keeps a carrier's beats from the tail on only while the
  // pipeline holds a burst of it: from the take of its estimate to the take
  // of its window end
  logic [Carriers-1:0] holding_before;
  logic [Carriers-1:0] took_before;
  logic [Carriers-1:0] ended_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_before <= '0;
      took_before    <= '0;
      ended_before   <= '0;
    end else begin
      holding_before <= holding;
      took_before    <= take ? Carriers'(1) << take_carrier : '0;
      ended_before   <= end_take;
    end
  end

  a_read_holding :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> holding[ring_carrier])
  else $error("carrier %0d ring read without a burst held", $sampled(ring_carrier));

  for (genvar c = 0; c < Carriers; c++) begin : g_holding
    a_holding_from_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        holding[c] != holding_before[c] |-> (holding[c] ? took_before[c] : ended_before[c]))
    else $error("carrier %0d holding changes without a take or a window end", c);

    a_take_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        took_before[c] |-> holding[c] && !holding_before[c])
    else $error("carrier %0d estimate taken while a burst is held", c);

    a_end_releases :
    assert property (@(posedge clk) disable iff (!rst_n) ended_before[c] |-> !holding[c])
    else $error("carrier %0d still holds a burst after its window end was taken", c);
  end

  // ===========================================================================
  // Burst groups
  // ===========================================================================
  // One header and estimate pair, then LLRs, then one trailer, per take
  group_e group_q   [Carriers];
  int     takes_q;
  int     headers_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q   <= '{default: GroupClosed};
      takes_q   <= 0;
      headers_q <= 0;
    end else begin
      if (take) begin
        takes_q <= takes_q + 1;
      end
      if (item_valid) begin
        case (item_kind)
          KindHeader: begin
            group_q[item_carrier] <= GroupHeader;
            headers_q <= headers_q + 1;
          end
          KindEstimate: group_q[item_carrier] <= GroupOpen;
          KindTrailer:  group_q[item_carrier] <= GroupClosed;
          default:      ;
        endcase
      end
    end
  end

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(item_valid))
  else $error("item valid unknown");

  a_header_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_kind == KindHeader |-> group_q[item_carrier] == GroupClosed)
  else $error("carrier %0d header inside an open burst", $sampled(item_carrier));

  a_estimate_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_kind == KindEstimate |-> group_q[item_carrier] == GroupHeader)
  else $error("carrier %0d estimate not right after its header", $sampled(item_carrier));

  a_body_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && (item_kind == KindLlr || item_kind == KindTrailer)
      |-> group_q[item_carrier] == GroupOpen)
  else $error("carrier %0d symbol or trailer outside a burst", $sampled(item_carrier));

  a_header_per_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      headers_q <= takes_q && takes_q <= headers_q + ItemsAhead)
  else $error("%0d takes against %0d headers", $sampled(takes_q), $sampled(headers_q));

endmodule
