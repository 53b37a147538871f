// =============================================================================
// oc_demod_ingest_checker.sv : window, list and region queue assertions
// =============================================================================

module oc_demod_ingest_checker
  import oc_demod_pkg::*;
#(
    parameter  int unsigned LookupW = $clog2(Carriers) + 1,
    parameter  int unsigned Windows = 256,
    localparam int unsigned EntryW  = $clog2(Windows)
) (
    input logic clk,
    input logic rst_n,

    input logic s_sample_tready,

    // Open windows and rings
    input logic [Carriers-1:0] storing,
    input logic [Carriers-1:0] holds,
    input logic [  CountW-1:0] stored      [Carriers],
    input logic [  EntryW-1:0] window_entry[Carriers],
    input logic [Carriers-1:0] busy,
    input logic [  CountW-1:0] region_base [Carriers],
    input logic [  CountW-1:0] tail        [Carriers],
    input logic [Carriers-1:0] holding,
    input logic [  CountW-1:0] oldest      [Carriers],
    input logic [  CountW-1:0] shown       [Carriers],

    // Beat decision
    input logic                beat_valid,
    input logic [CarrierW-1:0] beat_carrier,
    input logic [  SfTagW-1:0] beat_sf,
    input logic [   SlotW-1:0] beat_slot,
    input logic                opening,
    input logic                start,
    input logic                store,
    input logic [Carriers-1:0] give_back,

    // Pool
    input logic               free_valid,
    input logic [ EntryW-1:0] free_entry,
    input logic [Windows-1:0] free,

    // Lookups and answers
    input logic [ LookupW-1:0] lookup_head,
    input logic [ LookupW-1:0] lookup_issue,
    input logic [ LookupW-1:0] lookup_tail,
    input logic                request_take,
    input logic [CarrierW-1:0] request_carrier,
    input logic                rsp_valid,
    input logic                answer_valid,
    input logic                answer_keep,
    input logic [CarrierW-1:0] answer_carrier,
    input logic [  EntryW-1:0] answer_entry,

    // Lists and heads
    input logic [Carriers-1:0] listed,
    input logic [  EntryW-1:0] first       [Carriers],
    input logic [Carriers-1:0] loaded,
    input logic [Carriers-1:0] region_sent,
    input logic [Carriers-1:0] now_ended,
    input logic [  CountW-1:0] now_end     [Carriers],
    input logic [Carriers-1:0] close,

    // Region server and queue
    input logic                serve,
    input logic [CarrierW-1:0] serve_carrier,
    input logic                push,
    input logic [CarrierW-1:0] push_carrier,
    input logic [  ClassW-1:0] push_class,
    input logic                pop,
    input logic [CarrierW-1:0] pop_carrier,
    input logic [  ClassW-1:0] pop_class,
    input logic                region_valid,
    input logic                region_ready,
    input logic [CarrierW-1:0] region_carrier,
    input logic                region_skip,
    input logic [ StatusW-1:0] region_status,
    input logic [Carriers-1:0] waiting,
    input logic                done,
    input logic [CarrierW-1:0] done_carrier,

    // Window ends
    input logic                end_valid,
    input logic [CarrierW-1:0] end_carrier,
    input logic [  CountW-1:0] end_count
);

  localparam logic [CountW-1:0] RingFull = CountW'(RingDepth);

  // ---------------------------------------------------------------------------
  // Window bases
  // ---------------------------------------------------------------------------
  // The base of every window by pool entry, and per carrier the bases of the
  // windows whose lookups are unanswered, in start order
  logic [  CountW-1:0] entry_base     [Windows];
  logic [  CountW-1:0] unanswered     [Carriers][$];
  logic [Carriers-1:0] asked;
  logic [  CountW-1:0] asked_base     [Carriers];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (unanswered[c]) unanswered[c].delete();
    end else begin
      if (answer_valid && unanswered[answer_carrier].size() != 0) begin
        void'(unanswered[answer_carrier].pop_front());
      end
      if (beat_valid && start) begin
        entry_base[free_entry] <= stored[beat_carrier];
        unanswered[beat_carrier].push_back(stored[beat_carrier]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      asked[c]      = unanswered[c].size() != 0;
      asked_base[c] = asked[c] ? unanswered[c][0] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample port
  // ---------------------------------------------------------------------------
  a_ready_out_of_reset :
  assert property (@(posedge clk) s_sample_tready == rst_n)
  else $error("%m: sample ready is low out of reset or high in reset");

  // ---------------------------------------------------------------------------
  // Ring occupancy and the stored count
  // ---------------------------------------------------------------------------
  // Count a is later than count b, within half the count range
  function automatic logic later(input logic [CountW-1:0] a, input logic [CountW-1:0] b);
    logic [CountW-1:0] difference;
    difference = a - b;
    return (difference != '0) && !difference[CountW-1];
  endfunction

  logic [CountW-1:0] oldest_before[Carriers];

  always_ff @(posedge clk) begin
    oldest_before <= oldest;
  end

  for (genvar c = 0; c < Carriers; c++) begin : g_carrier
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) CountW'(stored[c] - oldest[c]) <= RingFull)
    else
      $error(
          "%m: carrier %0d ring holds %0d beats past the oldest needed",
          c,
          $sampled(
              CountW'(stored[c] - oldest[c])
          )
      );

    a_oldest_forward :
    assert property (@(posedge clk) disable iff (!rst_n) !later(oldest_before[c], oldest[c]))
    else
      $error(
          "%m: carrier %0d oldest needed count moves back from %0d to %0d",
          c,
          $sampled(
              oldest_before[c]
          ),
          $sampled(
              oldest[c]
          )
      );

    a_oldest_tail :
    assert property (@(posedge clk) disable iff (!rst_n) holding[c] |-> !later(oldest[c], tail[c]))
    else
      $error(
          "%m: carrier %0d oldest needed count %0d passes the pipeline's tail %0d",
          c,
          $sampled(
              oldest[c]
          ),
          $sampled(
              tail[c]
          )
      );

    a_oldest_region :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[c] || waiting[c] |-> !later(oldest[c], region_base[c]))
    else
      $error(
          "%m: carrier %0d oldest needed count %0d passes its queued region at %0d",
          c,
          $sampled(
              oldest[c]
          ),
          $sampled(
              region_base[c]
          )
      );

    // Once the head has queued its region, the region and then the pipeline
    // hold its beats
    a_oldest_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        listed[c] && !(loaded[c] && region_sent[c]) |-> !later(oldest[c], entry_base[first[c]]))
    else
      $error(
          "%m: carrier %0d oldest needed count %0d passes its list's first window at %0d",
          c,
          $sampled(
              oldest[c]
          ),
          $sampled(
              entry_base[first[c]]
          )
      );

    a_oldest_unanswered :
    assert property (@(posedge clk) disable iff (!rst_n)
        asked[c] |-> !later(oldest[c], asked_base[c]))
    else
      $error(
          "%m: carrier %0d oldest needed count %0d passes its oldest unanswered window at %0d",
          c,
          $sampled(
              oldest[c]
          ),
          $sampled(
              asked_base[c]
          )
      );

    // A dropped window gives its beats back only when no start of its
    // carrier writes the count in the same cycle
    a_count_writers :
    assert property (@(posedge clk) disable iff (!rst_n)
        give_back[c] |-> !(beat_valid && start && (beat_carrier == CarrierW'(c))))
    else $error("%m: carrier %0d stored count set back in the cycle of a window start", c);

    // The pipeline sees no beat past the end of a head that has not sent it
    a_shown_unsent_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        loaded[c] && now_ended[c] |-> shown[c] == now_end[c])
    else
      $error(
          "%m: carrier %0d shows %0d beats stored with its head's end at %0d",
          c,
          $sampled(
              shown[c]
          ),
          $sampled(
              now_end[c]
          )
      );
  end

  a_store_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      store |-> beat_valid && (start || storing[beat_carrier]))
  else $error("%m: beat stored outside a window");

  // ---------------------------------------------------------------------------
  // Window pool
  // ---------------------------------------------------------------------------
  // The pool is sized for every entry that lookups, lists and regions can
  // hold at once, so a window start never finds it empty.
  a_pool_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> free_valid)
  else $error("%m: window start of carrier %0d finds the pool empty", $sampled(beat_carrier));

  a_pool_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free[free_entry])
  else $error("%m: pool offers entry %0d, which is in use", $sampled(free_entry));

  a_answer_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> !free[answer_entry])
  else $error("%m: lookup answer for free entry %0d", $sampled(answer_entry));

  for (genvar c = 0; c < Carriers; c++) begin : g_holds
    a_holds_in_use :
    assert property (@(posedge clk) disable iff (!rst_n) holds[c] |-> !free[window_entry[c]])
    else $error("%m: open window of carrier %0d holds a free entry", c);
  end

  // ---------------------------------------------------------------------------
  // Lists in slot order
  // ---------------------------------------------------------------------------
  // A model of each carrier's list, from the appends and the heads leaving,
  // with the superframe and slot of every entry from its window start.
  logic        [ EntryW-1:0] model         [Carriers] [$];
  logic        [ SfTagW-1:0] entry_sf      [Windows];
  logic        [  SlotW-1:0] entry_slot    [Windows];
  logic        [ SfTagW-1:0] appended_sf   [Carriers];
  logic        [  SlotW-1:0] appended_slot [Carriers];
  logic        [Carriers-1:0] appended;
  logic                      append_late;
  logic        [ SfTagW-1:0] append_ahead;

  assign append_ahead = entry_sf[answer_entry] - appended_sf[answer_carrier];
  assign append_late = !appended[answer_carrier] || (append_ahead != '0 && !append_ahead[SfTagW-1]) ||
      (append_ahead == '0 && entry_slot[answer_entry] > appended_slot[answer_carrier]);

  logic [Carriers-1:0] list_fault;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model[c]) model[c].delete();
      appended <= '0;
    end else begin
      if (beat_valid && start) begin
        entry_sf[free_entry]   <= beat_sf;
        entry_slot[free_entry] <= beat_slot;
      end
      for (int c = 0; c < Carriers; c++) begin
        if (close[c] && model[c].size() != 0) begin
          void'(model[c].pop_front());
        end
      end
      if (answer_keep) begin
        model[answer_carrier].push_back(answer_entry);
        appended[answer_carrier]      <= 1'b1;
        appended_sf[answer_carrier]   <= entry_sf[answer_entry];
        appended_slot[answer_carrier] <= entry_slot[answer_entry];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      if (model[c].size() == 0) begin
        list_fault[c] = listed[c];
      end else begin
        list_fault[c] = !listed[c] || (first[c] != model[c][0]);
      end
    end
  end

  a_append_order :
  assert property (@(posedge clk) disable iff (!rst_n) answer_keep |-> append_late)
  else $error("%m: carrier %0d appends a window of an earlier slot", $sampled(answer_carrier));

  for (genvar c = 0; c < Carriers; c++) begin : g_list
    a_list_first :
    assert property (@(posedge clk) disable iff (!rst_n) !list_fault[c])
    else $error("%m: carrier %0d list head out of order", c);
  end

  // ---------------------------------------------------------------------------
  // One region and one end per kept window
  // ---------------------------------------------------------------------------
  // Per carrier, the windows kept, regions queued, ends sent and estimates
  // taken. A head queues its region only after the head before it sent its
  // end, and sends its own end only after its region.
  int unsigned kept_count  [Carriers];
  int unsigned pushed_count[Carriers];
  int unsigned closed_count[Carriers];
  int unsigned taken_count [Carriers];
  int unsigned sent_count  [Carriers];
  logic [Carriers-1:0] waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      for (int c = 0; c < Carriers; c++) begin
        kept_count[c]   <= 0;
        pushed_count[c] <= 0;
        closed_count[c] <= 0;
        taken_count[c]  <= 0;
        sent_count[c]   <= 0;
      end
    end else begin
      waiting_q <= waiting;
      for (int c = 0; c < Carriers; c++) begin
        if (answer_keep && (answer_carrier == CarrierW'(c))) begin
          kept_count[c] <= kept_count[c] + 1;
        end
        if (serve && (serve_carrier == CarrierW'(c))) begin
          pushed_count[c] <= pushed_count[c] + 1;
        end
        if (close[c]) begin
          closed_count[c] <= closed_count[c] + 1;
        end
        if (waiting_q[c] && !waiting[c]) begin
          taken_count[c] <= taken_count[c] + 1;
        end
        if (end_valid && (end_carrier == CarrierW'(c))) begin
          sent_count[c] <= sent_count[c] + 1;
        end
      end
    end
  end

  a_push_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      serve |-> pushed_count[serve_carrier] == closed_count[serve_carrier] &&
                pushed_count[serve_carrier] < kept_count[serve_carrier])
  else $error("%m: carrier %0d queues a region without a kept window", $sampled(serve_carrier));

  for (genvar c = 0; c < Carriers; c++) begin : g_close
    a_end_after_region :
    assert property (@(posedge clk) disable iff (!rst_n)
        close[c] |-> pushed_count[c] == closed_count[c] + 1)
    else $error("%m: carrier %0d sends an end before its region", c);
  end

  // The k-th end needs the k-th region, which is queued only after the
  // estimate of the window before it was taken, so with the trailers in
  // order at most two ends wait in the pipeline
  a_end_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> sent_count[end_carrier] <= taken_count[end_carrier])
  else $error("%m: carrier %0d sends a third end before the pipeline takes the first",
              $sampled(end_carrier));

  a_push_idle :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> !busy[serve_carrier])
  else $error("%m: carrier %0d queues a region while another is out", $sampled(serve_carrier));

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> !waiting[serve_carrier])
  else
    $error("%m: carrier %0d queues a region while its estimate waits", $sampled(serve_carrier));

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

  longint unsigned cycle;
  longint unsigned start_cycle[Carriers];
  longint unsigned lookup_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (start) begin
        start_cycle[lookup_tail[CarrierW-1:0]] <= cycle;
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

  logic        [Carriers-1:0] region_waits;
  logic        [Carriers-1:0] excused;
  logic        [Carriers-1:0] pushed_since[Carriers];
  int unsigned                ready_count [Carriers];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_waits <= '0;
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        if (push && (push_carrier == CarrierW'(c))) begin
          region_waits[c] <= 1'b1;
          excused[c]      <= 1'b0;
          pushed_since[c] <= '0;
          ready_count[c]  <= 0;
        end else if (region_waits[c]) begin
          if (region_valid && region_ready && (region_carrier == CarrierW'(c))) begin
            region_waits[c] <= 1'b0;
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
        region_waits[c] && !excused[c] |-> ready_count[c] < WaitBound)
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
