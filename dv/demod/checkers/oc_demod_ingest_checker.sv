// =============================================================================
// oc_demod_ingest_checker.sv : window state and region queue assertions
// =============================================================================

module oc_demod_ingest_checker
  import oc_demod_pkg::*;
#(
    parameter int unsigned LookupW = $clog2(Carriers) + 1,
    // Region entry of the ingest: base, window, skip, status and turn
    parameter int unsigned EntryW  = CountW + WindowW + 1 + StatusW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic s_sample_tready,

    // Window state
    input logic [Carriers-1:0] active,
    input logic [Carriers-1:0] hit,
    input logic [Carriers-1:0] storing,
    input logic [Carriers-1:0] ended,
    input logic [Carriers-1:0] region_sent,
    input logic [Carriers-1:0] end_sent,
    input logic [Carriers-1:0] busy,
    input logic [Carriers-1:0] held,
    input logic [Carriers-1:0] turn,
    input logic [  CountW-1:0] stored     [Carriers],
    input logic [EntryW-1:0]   region_entry[Carriers],
    input logic [  CountW-1:0] tail       [Carriers],
    input logic [  CountW-1:0] shown      [Carriers],

    // Beat decision
    input logic                beat_carrier_valid,
    input logic [CarrierW-1:0] beat_carrier,
    input logic                start,
    input logic                hold,
    input logic                promote,
    input logic [CarrierW-1:0] promote_carrier,
    input logic                store,
    input logic                answer_keep,
    input logic [CarrierW-1:0] answer_carrier,

    // Lookups
    input logic [ LookupW-1:0] lookup_head,
    input logic [ LookupW-1:0] lookup_issue,
    input logic [ LookupW-1:0] lookup_tail,
    input logic                request_take,
    input logic [CarrierW-1:0] request_carrier,
    input logic                rsp_valid,

    // Region queue
    input logic                push,
    input logic [CarrierW-1:0] push_carrier,
    input logic [Carriers-1:0] entry_cut,
    input logic [  ClassW-1:0] push_class,
    input logic                pop,
    input logic [CarrierW-1:0] pop_carrier,
    input logic                region_valid,
    input logic                region_ready,
    input logic [CarrierW-1:0] region_carrier,
    input logic                region_skip,
    input logic [ StatusW-1:0] region_status,
    input logic [  ClassW-1:0] pop_class,
    input logic                done,
    input logic [CarrierW-1:0] done_carrier,

    // Window ends
    input logic                end_valid,
    input logic [CarrierW-1:0] end_carrier,
    input logic [  CountW-1:0] end_count
);

  localparam logic [CountW-1:0] RingFull = CountW'(RingDepth);

  logic [  CountW-1:0] region_base[Carriers];
  logic [Carriers-1:0] region_turn;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      region_base[c] = region_entry[c][EntryW-1-:CountW];
      region_turn[c] = region_entry[c][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Sample port
  // ---------------------------------------------------------------------------
  a_ready_out_of_reset :
  assert property (@(posedge clk) s_sample_tready == rst_n)
  else $error("%m: sample ready is low out of reset or high in reset");

  // ---------------------------------------------------------------------------
  // Window state and ring occupancy
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < Carriers; c++) begin : g_carrier
    a_storing_active :
    assert property (@(posedge clk) disable iff (!rst_n) storing[c] |-> active[c] || held[c])
    else $error("%m: carrier %0d stores beats without a window", c);

    a_ended_not_storing :
    assert property (@(posedge clk) disable iff (!rst_n)
        ended[c] && active[c] && !held[c] |-> !storing[c])
    else $error("%m: carrier %0d stores beats after its window ended", c);

    a_sent_after_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[c] && (region_sent[c] || end_sent[c]) |-> hit[c])
    else $error("%m: carrier %0d sent its region or end before its burst was known", c);

    a_end_after_ended :
    assert property (@(posedge clk) disable iff (!rst_n) active[c] && end_sent[c] |-> ended[c])
    else $error("%m: carrier %0d sent its end before the window ended", c);

    a_occupancy_tail :
    assert property (@(posedge clk) disable iff (!rst_n) CountW'(stored[c] - tail[c]) <= RingFull)
    else
      $error(
          "%m: carrier %0d ring holds %0d beats past the pipeline",
          c,
          $sampled(
              CountW'(stored[c] - tail[c])
          )
      );

    a_occupancy_region :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[c] |-> CountW'(stored[c] - region_base[c]) <= RingFull)
    else
      $error(
          "%m: carrier %0d ring holds %0d beats past its UW region",
          c,
          $sampled(
              CountW'(stored[c] - region_base[c])
          )
      );
  end

  a_store_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      store |-> beat_carrier_valid && (start || hold || storing[beat_carrier]))
  else $error("%m: beat stored outside a window");

  // ---------------------------------------------------------------------------
  // One region and one end per kept window
  // ---------------------------------------------------------------------------
  logic [Carriers-1:0] kept;
  logic [Carriers-1:0] pushed;
  logic [Carriers-1:0] closed;
  logic                opened;
  logic [CarrierW-1:0] opened_carrier;
  logic                cut;
  logic                cut_pushed;
  logic                cut_q;
  logic [CarrierW-1:0] cut_carrier_q;
  logic                own_push;
  logic                own_end;

  // A window opens at a start or at the promotion of a held start. A start
  // on a carrier whose kept window has not sent its region and end cuts that
  // window, which sends them in the next cycle. The end of a window closed in
  // the cycle before leaves as the next window opens, so it counts as sent
  // for the old window.
  logic                end_now;

  assign opened = start || promote;
  assign opened_carrier = start ? beat_carrier : promote_carrier;
  assign end_now = own_end && (end_carrier == opened_carrier);
  assign cut = start && kept[beat_carrier] &&
      !(pushed[beat_carrier] && (closed[beat_carrier] || end_now));
  assign cut_pushed = pushed[beat_carrier];
  assign own_push = push && !(cut_q && (push_carrier == cut_carrier_q));
  assign own_end = end_valid && !(cut_q && (end_carrier == cut_carrier_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept   <= '0;
      pushed <= '0;
      closed <= '0;
      cut_q  <= 1'b0;
    end else begin
      cut_q <= cut;
      if (opened) begin
        kept[opened_carrier]   <= 1'b0;
        pushed[opened_carrier] <= 1'b0;
        closed[opened_carrier] <= 1'b0;
      end
      if (answer_keep) begin
        kept[answer_carrier] <= 1'b1;
      end
      if (own_push) begin
        pushed[push_carrier] <= 1'b1;
      end
      if (own_end && !(opened && end_now)) begin
        closed[end_carrier] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cut) begin
      cut_carrier_q <= beat_carrier;
    end
  end

  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !pushed[push_carrier])
  else $error("%m: second region of one window, carrier %0d", $sampled(push_carrier));

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !closed[end_carrier])
  else $error("%m: second end of one window, carrier %0d", $sampled(end_carrier));

  a_push_kept :
  assert property (@(posedge clk) disable iff (!rst_n) own_push |-> kept[push_carrier])
  else $error("%m: region of a window without a burst, carrier %0d", $sampled(push_carrier));

  a_end_kept :
  assert property (@(posedge clk) disable iff (!rst_n) own_end |-> kept[end_carrier])
  else $error("%m: end of a window without a burst, carrier %0d", $sampled(end_carrier));

  a_push_idle :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !busy[push_carrier])
  else $error("%m: carrier %0d queues a region while another is out", $sampled(push_carrier));

  a_start_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !held[beat_carrier])
  else $error("%m: carrier %0d starts a window past its held start", $sampled(beat_carrier));

  a_promote_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      promote |-> held[promote_carrier] && !active[promote_carrier] && !start)
  else $error("%m: held start of carrier %0d promoted too early", $sampled(promote_carrier));

  a_cut_open :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> storing[beat_carrier])
  else
    $error(
        "%m: carrier %0d starts a window before the last one sent its region and end",
        $sampled(
            beat_carrier
        )
    );

  a_cut_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut |=> end_valid && (end_carrier == cut_carrier_q))
  else $error("%m: window of carrier %0d cut without its end", $sampled(cut_carrier_q));

  a_cut_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && !cut_pushed |=> push && (push_carrier == cut_carrier_q))
  else $error("%m: window of carrier %0d cut without its region", $sampled(cut_carrier_q));

  // A skipped region of a cut writes the region entry of the pushed carrier only
  a_cut_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_cut != '0 |-> push && (entry_cut == (Carriers'(1) << push_carrier)))
  else
    $error("%m: cut region entry written beside the push of carrier %0d", $sampled(push_carrier));

  // The pipeline must see no beat past a window's end before the end itself
  a_end_before_beats :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> shown[end_carrier] == end_count)
  else
    $error(
        "%m: carrier %0d shows %0d beats stored with its window end at %0d",
        $sampled(
            end_carrier
        ),
        $sampled(
            shown[end_carrier]
        ),
        $sampled(
            end_count
        )
    );

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy[done_carrier])
  else $error("%m: UW engine done for carrier %0d without a region", $sampled(done_carrier));

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  a_lookup_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      LookupW'(lookup_issue - lookup_head) <= LookupW'(lookup_tail - lookup_head) &&
      LookupW'(lookup_tail - lookup_head) <= LookupW'(Carriers))
  else $error("%m: lookup pointers out of order");

  a_answer_issued :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> lookup_head != lookup_issue)
  else $error("%m: lookup answer without a request");

  // Lookup age from the window's first beat on the port. The start is decided
  // two stages after the port.
  localparam int unsigned IntakeStages = 2;
  localparam int unsigned LookupLimit = 200;

  // A held start's lookup counts from its own first beat, not its promotion.
  longint unsigned cycle;
  longint unsigned start_cycle[Carriers];
  longint unsigned held_cycle [Carriers];
  longint unsigned lookup_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (start) begin
        start_cycle[lookup_tail[CarrierW-1:0]] <= cycle;
      end else if (promote) begin
        start_cycle[lookup_tail[CarrierW-1:0]] <= held_cycle[promote_carrier];
      end
      if (hold) begin
        held_cycle[beat_carrier] <= cycle;
      end
    end
  end

  assign lookup_age = cycle - start_cycle[lookup_issue[CarrierW-1:0]] + IntakeStages;

  a_lookup_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_issue != lookup_tail) |-> request_take || (lookup_age < LookupLimit))
  else
    $error(
        "%m: lookup of carrier %0d still waits %0d cycles after its window's first beat",
        $sampled(
            request_carrier
        ),
        $sampled(
            lookup_age
        )
    );

  // ---------------------------------------------------------------------------
  // Region queue order
  // ---------------------------------------------------------------------------
  logic        [Carriers-1:0] queued;
  logic        [  ClassW-1:0] queued_class[Carriers];
  int unsigned                queued_seq  [Carriers];
  int unsigned                seq;
  logic                       order_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      seq    <= 0;
    end else begin
      if (pop) begin
        queued[pop_carrier] <= 1'b0;
      end
      if (push) begin
        queued[push_carrier]       <= 1'b1;
        queued_class[push_carrier] <= push_class;
        queued_seq[push_carrier]   <= seq;
        seq                        <= seq + 1;
      end
    end
  end

  always_comb begin
    order_fault = 1'b0;
    for (int c = 0; c < Carriers; c++) begin
      if (queued[c] && (queued_class[c] < queued_class[pop_carrier])) begin
        order_fault = 1'b1;
      end
      if (queued[c] && (queued_class[c] == queued_class[pop_carrier]) &&
          (queued_seq[c] < queued_seq[pop_carrier])) begin
        order_fault = 1'b1;
      end
    end
  end

  a_push_new :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !queued[push_carrier])
  else $error("%m: carrier %0d queued twice", $sampled(push_carrier));

  // A queued region reads its burst at its pop, so no answer may write that half
  a_answer_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_keep |-> !(queued[answer_carrier] &&
                        (region_turn[answer_carrier] == turn[answer_carrier])))
  else
    $error("%m: carrier %0d burst written over the burst of its queued region",
           $sampled(answer_carrier));

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> queued[pop_carrier] && (queued_class[pop_carrier] == pop_class))
  else $error("%m: region of carrier %0d served but not queued", $sampled(pop_carrier));

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !order_fault)
  else
    $error(
        "%m: region of carrier %0d served ahead of a faster or older one", $sampled(pop_carrier)
    );

  // A skipped region is never searched, so its entry's status is all that
  // gives the burst its GAP or OVERRUN header and trailer
  a_skip_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_valid && region_skip |-> region_status inside {StatusGap, StatusOverrun})
  else
    $error(
        "%m: skipped region of carrier %0d leaves with status %0d",
        $sampled(
            region_carrier
        ),
        $sampled(
            region_status
        )
    );

  a_queue_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queued != '0) && (!region_valid || region_ready) |-> pop)
  else $error("%m: region queue holds a region but does not serve it");

  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !region_valid || region_ready)
  else $error("%m: region served over one the UW engine has not taken");

  // ---------------------------------------------------------------------------
  // Region wait
  // ---------------------------------------------------------------------------
  // A region is taken by the UW engine at the latest in the engine-ready
  // cycle numbered WaitBound after its push, unless some other carrier was
  // pushed twice while it waited.
  localparam int unsigned WaitBound = 2 * Carriers - 1;

  logic        [Carriers-1:0] waiting;
  logic        [Carriers-1:0] excused;
  logic        [Carriers-1:0] pushed_since[Carriers];
  int unsigned                ready_count [Carriers];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        if (push && (push_carrier == CarrierW'(c))) begin
          waiting[c]      <= 1'b1;
          excused[c]      <= 1'b0;
          pushed_since[c] <= '0;
          ready_count[c]  <= 0;
        end else if (waiting[c]) begin
          if (region_valid && region_ready && (region_carrier == CarrierW'(c))) begin
            waiting[c] <= 1'b0;
          end
          if (region_ready) begin
            ready_count[c] <= ready_count[c] + 1;
          end
          if (push) begin
            pushed_since[c][push_carrier] <= 1'b1;
            if (pushed_since[c][push_carrier]) begin
              excused[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar c = 0; c < Carriers; c++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[c] && !excused[c] |-> ready_count[c] < WaitBound)
    else
      $error(
          "%m: region of carrier %0d not taken in %0d engine-ready cycles",
          c,
          $sampled(
              ready_count[c]
          )
      );
  end

endmodule
