// =============================================================================
// oc_demod_ingest.sv : sample intake, open windows and lookups
// =============================================================================

module oc_demod_ingest
  import oc_demod_pkg::*;
#(
    localparam int unsigned LookupW = $clog2(Carriers) + 1,
    localparam int unsigned Windows = 256,
    localparam int unsigned EntryW  = $clog2(Windows)
) (
    input logic clk,
    input logic rst_n,

    // Samples
    input  logic [ BeatW-1:0] s_sample_tdata,
    input  logic [TuserW-1:0] s_sample_tuser,
    input  logic              s_sample_tvalid,
    output logic              s_sample_tready,

    // Unit links
    oc_demod_cfg_if.unit      settings,
    oc_demod_lookup_if.ingest lookup,
    oc_demod_region_if.queue  region,
    oc_demod_window_if.ingest window,
    oc_demod_event_if.source  events,
    oc_demod_ref_if.source    refs,

    // Ring write
    output logic                 ring_write,
    output logic [ CarrierW-1:0] ring_carrier,
    output logic [RingAddrW-1:0] ring_addr,
    output logic [    BeatW-1:0] ring_data,

    // Output reservation at a burst start
    output logic reserve,
    input  logic reserve_grant,

    // Input superframe
    output logic              input_seen,
    output logic              cur_valid,
    output logic [SfTagW-1:0] cur_sf
);

  localparam logic [OffsetW-1:0] WindowStart = OffsetW'(BurstStart);
  localparam logic [OffsetW-1:0] RegionLast = OffsetW'(BurstStart + UwSymbols - 1);
  localparam logic [OffsetW-1:0] WindowLast = OffsetW'(BurstStart + BurstSymbols);
  localparam logic [CountW-1:0] RingFull = CountW'(RingDepth);

  // Symbols of a superframe on class k
  function automatic logic [SymbolW-1:0] symbol_limit(input logic [ClassW-1:0] class_id);
    return SymbolW'((SlotsPerSf * 1024) >> class_id);
  endfunction

  // ---------------------------------------------------------------------------
  // Take stage
  // ---------------------------------------------------------------------------
  logic                take_valid;
  logic [CarrierW-1:0] take_carrier;
  logic [  SfTagW-1:0] take_sf;
  logic [ SymbolW-1:0] take_symbol;
  logic [   BeatW-1:0] take_data;
  logic                sample_take;

  // Ready follows the reset input itself, so that no beat is taken in reset
  // and the first beat can be taken in the first cycle after it
  assign s_sample_tready = rst_n;
  assign sample_take = s_sample_tvalid && s_sample_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
      cur_valid  <= 1'b0;
    end else begin
      take_valid <= sample_take;
      if (sample_take) begin
        cur_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_take) begin
      take_carrier <= s_sample_tuser[CarrierW-1:0];
      take_sf      <= s_sample_tuser[CarrierW+:SfTagW];
      take_symbol  <= s_sample_tuser[CarrierW+SfTagW+:SymbolW];
      take_data    <= s_sample_tdata;
      cur_sf       <= s_sample_tuser[CarrierW+:SfTagW];
    end
  end

  assign input_seen          = cur_valid;
  assign lookup.cur_valid    = cur_valid;
  assign lookup.cur_sf       = cur_sf;

  // The list answer for this beat comes back in the decide stage
  assign lookup.info_valid   = take_valid;
  assign lookup.info_sf      = take_sf;
  assign lookup.info_carrier = take_carrier;

  // ---------------------------------------------------------------------------
  // Decide stage registers
  // ---------------------------------------------------------------------------
  logic                beat_valid;
  logic [CarrierW-1:0] beat_carrier;
  logic [Carriers-1:0] beat_here;
  logic [  SfTagW-1:0] beat_sf;
  logic [ SymbolW-1:0] beat_symbol;
  logic [   BeatW-1:0] beat_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= take_valid;
    end
  end

  // The carrier is also kept one-hot, so that its state is read through
  // AND-OR trees and written without a decode in this stage.
  always_ff @(posedge clk) begin
    if (take_valid) begin
      beat_carrier <= take_carrier;
      beat_here    <= Carriers'(1) << take_carrier;
      beat_sf      <= take_sf;
      beat_symbol  <= take_symbol;
      beat_data    <= take_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Open windows
  // ---------------------------------------------------------------------------
  // storing:  beats of the carrier's newest window go into the ring
  // reached:  the last beat of its UW region is stored
  // holds:    it still holds its pool entry (lookup unanswered, or kept and
  //           its region not yet out of the queue)
  // searched: its region was queued while it was the head, so an undetected
  //           UW ends it
  logic [Carriers-1:0] storing;
  logic [Carriers-1:0] reached;
  logic [Carriers-1:0] holds;
  logic [Carriers-1:0] searched;
  logic [ StatusW-1:0] status      [Carriers];
  logic [ WindowW-1:0] latched     [Carriers];
  logic [  ClassW-1:0] class_of    [Carriers];
  logic [  SfTagW-1:0] window_sf   [Carriers];
  logic [ SymbolW-1:0] next_symbol [Carriers];
  logic [  CountW-1:0] base        [Carriers];
  logic [  CountW-1:0] stored      [Carriers];
  logic [  EntryW-1:0] window_entry[Carriers];

  // From the window lists
  logic                free_valid;
  logic [  EntryW-1:0] free_entry;
  logic [Carriers-1:0] search_open;
  logic [Carriers-1:0] needed;
  logic [  CountW-1:0] needed_base [Carriers];
  logic                pop_free;
  logic [CarrierW-1:0] pop_carrier;
  logic [  EntryW-1:0] pop_entry;
  logic [  CountW-1:0] shown       [Carriers];

  // ---------------------------------------------------------------------------
  // Beat rules
  // ---------------------------------------------------------------------------
  logic [ OffsetW-1:0] offset;
  logic [ WindowW-1:0] beat_window;
  logic [  CountW-1:0] beat_stored;
  logic                beat_storing;
  logic [  SfTagW-1:0] beat_window_sf;
  logic [ SymbolW-1:0] beat_next_symbol;
  logic [Carriers-1:0] ring_full;
  logic                bad;
  logic                open;
  logic                contiguous;
  logic                full;
  logic                follow;
  logic                gap;
  logic                at_start;
  logic                opening;
  logic                start;
  logic                store;
  logic                at_region_last;
  logic                at_window_last;
  logic                lookup_room;

  always_comb begin
    beat_window      = '0;
    beat_stored      = '0;
    beat_storing     = 1'b0;
    beat_window_sf   = '0;
    beat_next_symbol = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (beat_here[c]) begin
        beat_window      = beat_window | latched[c];
        beat_stored      = beat_stored | stored[c];
        beat_storing     = beat_storing | storing[c];
        beat_window_sf   = beat_window_sf | window_sf[c];
        beat_next_symbol = beat_next_symbol | next_symbol[c];
      end
    end
  end

  // Whether each carrier's ring is full is worked out for all carriers, and
  // the beat's carrier picks its bit, so that no subtraction follows the
  // carrier's state read. The ring holds the beats from the oldest one still
  // needed to the newest stored. That count is taken from a register, a cycle
  // old, so that the full test starts at flops. This only makes the test
  // more careful, because the count never moves back.
  logic [CountW-1:0] oldest[Carriers];

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      logic [CountW-1:0] behind;
      behind       = stored[c] - oldest[c];
      ring_full[c] = behind >= RingFull;
    end
  end

  assign offset = beat_symbol[OffsetW-1:0];

  assign bad = beat_valid && lookup.info_present && (beat_symbol >= symbol_limit(
      lookup.info_class
  ));
  assign open = beat_valid && !bad && beat_storing;
  assign contiguous = (beat_sf == beat_window_sf) && (beat_symbol == beat_next_symbol);
  assign full = (beat_here & ring_full) != '0;

  assign follow = open && contiguous;
  assign gap = open && !contiguous;

  // Every beat at offset 16 - W of a carrier with a list starts a window,
  // and ends the open one with GAP when it cuts it. A start needs room for
  // its lookup and a free pool entry.
  assign at_start = offset == WindowStart - OffsetW'(settings.cfg.window);
  assign opening = beat_valid && !bad && lookup.info_present && at_start && !follow;
  assign start = opening && lookup_room && free_valid;

  assign store = (follow || start) && !full;
  assign at_region_last = offset == RegionLast + OffsetW'(beat_window);
  assign at_window_last = offset == WindowLast + OffsetW'(beat_window);

  // ---------------------------------------------------------------------------
  // Ring write
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write <= 1'b0;
    end else begin
      ring_write <= store;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      ring_carrier <= beat_carrier;
      ring_addr    <= beat_stored[RingAddrW-1:0];
      ring_data    <= beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Superframe sweep
  // ---------------------------------------------------------------------------
  // Windows left open two superframes behind the input are closed with GAP,
  // one carrier per cycle. The swept carrier is also kept one-hot, so that
  // the refill server can pass it over without a decode.
  logic [CarrierW-1:0] sweep_index;
  logic [  SfTagW-1:0] sweep_behind;
  logic                sweep;
  logic [Carriers-1:0] sweep_here;

  assign sweep_behind = cur_sf - window_sf[sweep_index];
  assign sweep = cur_valid && storing[sweep_index] && (sweep_behind >= SfTagW'(2)) &&
      !sweep_behind[SfTagW-1] && !(beat_valid && (beat_carrier == sweep_index)) &&
      !(region.done && (region.done_carrier == sweep_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_index <= '0;
      sweep_here  <= Carriers'(1);
    end else begin
      sweep_index <= sweep_index + 1'b1;
      sweep_here  <= {sweep_here[Carriers-2:0], sweep_here[Carriers-1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup requests
  // ---------------------------------------------------------------------------
  // One entry per window start, kept in that order. Entries between head and
  // issue wait for their answer, those between issue and tail for the burst
  // table.
  logic [CarrierW-1:0] lookup_carrier[Carriers];
  logic [  SfTagW-1:0] lookup_sf     [Carriers];
  logic [   SlotW-1:0] lookup_slot   [Carriers];
  logic [  EntryW-1:0] lookup_entry  [Carriers];
  logic [  CountW-1:0] lookup_base   [Carriers];
  logic [ LookupW-1:0] lookup_head;
  logic [ LookupW-1:0] lookup_issue;
  logic [ LookupW-1:0] lookup_tail;
  logic [CarrierW-1:0] issue_index;
  logic [CarrierW-1:0] head_index;
  logic                request_take;

  assign lookup_room        = (lookup_tail - lookup_head) != LookupW'(Carriers);
  assign issue_index        = lookup_issue[CarrierW-1:0];
  assign head_index         = lookup_head[CarrierW-1:0];
  assign lookup.req_valid   = (lookup_issue != lookup_tail);
  assign lookup.req_carrier = lookup_carrier[issue_index];
  assign lookup.req_sf      = lookup_sf[issue_index];
  assign lookup.req_slot    = lookup_slot[issue_index];
  assign request_take       = lookup.req_valid && lookup.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_head  <= '0;
      lookup_issue <= '0;
      lookup_tail  <= '0;
    end else begin
      lookup_head  <= lookup_head + LookupW'(lookup.rsp_valid);
      lookup_issue <= lookup_issue + LookupW'(request_take);
      lookup_tail  <= lookup_tail + LookupW'(start);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      lookup_carrier[lookup_tail[CarrierW-1:0]] <= beat_carrier;
      lookup_sf[lookup_tail[CarrierW-1:0]]      <= beat_sf;
      lookup_slot[lookup_tail[CarrierW-1:0]]    <= beat_symbol[SymbolW-1:OffsetW];
      lookup_entry[lookup_tail[CarrierW-1:0]]   <= free_entry;
      lookup_base[lookup_tail[CarrierW-1:0]]    <= beat_stored;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup answers
  // ---------------------------------------------------------------------------
  // A hit that reserves its output beats is kept. Any other answer (no
  // record, a NO_EPOCH burst, which the plan unit sends on its side path, or
  // no reservation) frees the window's entry. The answer's carrier number is
  // read by the checkers only.
  logic                  answer_valid;
  logic                  answer_hit;
  // verilator lint_off UNUSEDSIGNAL
  logic   [CarrierW-1:0] answer_carrier;
  // verilator lint_on UNUSEDSIGNAL
  logic   [Carriers-1:0] answer_here;
  logic   [  EntryW-1:0] answer_entry;
  logic   [  CountW-1:0] answer_base;
  burst_t                answer_burst;
  logic                  answer_keep;
  logic                  answer_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else begin
      answer_valid <= lookup.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup.rsp_valid) begin
      answer_hit     <= lookup.rsp_hit;
      answer_carrier <= lookup_carrier[head_index];
      answer_here    <= Carriers'(1) << lookup_carrier[head_index];
      answer_entry   <= lookup_entry[head_index];
      answer_base    <= lookup_base[head_index];
      answer_burst   <= lookup.rsp_burst;
    end
  end

  assign reserve     = answer_valid && answer_hit;
  assign answer_keep = reserve && reserve_grant;
  assign answer_drop = answer_valid && !answer_keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refs.take      <= 1'b0;
      refs.take_bank <= 1'b0;
    end else begin
      refs.take      <= answer_keep;
      refs.take_bank <= answer_burst.bank;
    end
  end

  assign refs.release_ref  = 1'b0;
  assign refs.release_bank = 1'b0;

  // ---------------------------------------------------------------------------
  // Per-carrier open window update
  // ---------------------------------------------------------------------------
  // A dropped window that is still the carrier's newest gives its beats back.
  // A beat at offset 16 - W of the carrier in the same cycle may start the
  // next window from the same count. The early offset test stands for that
  // start, so that the late start decision stays off the stored count's
  // select, and otherwise only leaves the dropped beats unused in the ring.
  logic [Carriers-1:0] answer_own;
  logic [Carriers-1:0] give_back;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      answer_own[c] = answer_valid && answer_here[c] && holds[c] &&
          (answer_entry == window_entry[c]);
      give_back[c] = answer_own[c] && answer_drop && !(beat_valid && beat_here[c] && at_start);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      storing  <= '0;
      reached  <= '0;
      holds    <= '0;
      searched <= '0;
      for (int c = 0; c < Carriers; c++) begin
        stored[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        logic beat_now;
        logic full_here;
        logic done_here;
        logic closing;

        // The carrier's own full bit stands for full here, so that the ring
        // check is not gathered and spread again before the update.
        beat_now     = beat_valid && beat_here[c];
        full_here    = ring_full[c];
        done_here    = region.done && (region.done_carrier == CarrierW'(c));
        closing      = beat_now && (gap || (follow && (full_here || at_window_last)));

        // Beats of the open window
        if (beat_now && follow && !full_here) begin
          stored[c]      <= stored[c] + 1'b1;
          next_symbol[c] <= beat_symbol + 1'b1;
        end
        if (beat_now && follow && !full_here && at_region_last) begin
          reached[c] <= 1'b1;
        end

        // Window ends. A cut's GAP is found ahead of an undetected UW.
        if (closing) begin
          storing[c] <= 1'b0;
          status[c]  <= gap ? StatusGap : (full_here ? StatusOverrun : StatusOk);
        end else if (done_here && !region.done_detected && searched[c] && storing[c]) begin
          storing[c] <= 1'b0;
          status[c]  <= StatusMissed;
        end else if (sweep && sweep_here[c]) begin
          storing[c] <= 1'b0;
          status[c]  <= StatusGap;
        end

        // Answer without a kept burst, and region out of the queue
        if (answer_own[c] && answer_drop) begin
          storing[c] <= 1'b0;
          holds[c]   <= 1'b0;
        end
        if (give_back[c]) begin
          stored[c] <= base[c];
        end
        if (pop_free && (pop_carrier == CarrierW'(c)) && (pop_entry == window_entry[c])) begin
          holds[c] <= 1'b0;
        end
        if (search_open[c]) begin
          searched[c] <= 1'b1;
        end

        // Window start, after the end of the window that it cuts
        if (beat_now && start) begin
          storing[c]      <= !full_here;
          reached[c]      <= 1'b0;
          holds[c]        <= 1'b1;
          searched[c]     <= 1'b0;
          status[c]       <= full_here ? StatusOverrun : StatusOk;
          latched[c]      <= settings.cfg.window;
          class_of[c]     <= lookup.info_class;
          window_sf[c]    <= beat_sf;
          next_symbol[c]  <= beat_symbol + 1'b1;
          base[c]         <= stored[c];
          window_entry[c] <= free_entry;
          if (!full_here) begin
            stored[c] <= stored[c] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest beat still needed
  // ---------------------------------------------------------------------------
  // asking:  the newest window waits for its lookup answer. Answers come in
  //          start order, so every unanswered window is newer than every
  //          answered one.
  // pending: a count at or below the base of the oldest unanswered window
  //
  // A window end sent while later windows wait for answers sets pending to
  // that end, where the next window starts. Without it, pending could still
  // hold the base from that window's own answer after the pipeline has
  // passed it, and the oldest count would move back.
  logic [Carriers-1:0] asking;
  logic [  CountW-1:0] pending[Carriers];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asking <= '0;
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        if (beat_valid && beat_here[c] && start) begin
          asking[c] <= 1'b1;
        end else if (answer_own[c]) begin
          asking[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Carriers; c++) begin
      if (beat_valid && beat_here[c] && start && (!asking[c] || answer_own[c])) begin
        pending[c] <= stored[c];
      end else if (answer_valid && answer_here[c] && !answer_own[c]) begin
        pending[c] <= answer_base;
      end else if (window.end_valid && (window.end_carrier == CarrierW'(c))) begin
        pending[c] <= window.end_count;
      end
    end
  end

  // In order of age: the pipeline's tail while it holds a burst, the queued
  // region or else the list's first window, the oldest unanswered window,
  // and the stored count when the carrier needs no beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Carriers; c++) begin
        oldest[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        if (window.holding[c]) begin
          oldest[c] <= window.tail[c];
        end else if (needed[c]) begin
          oldest[c] <= needed_base[c];
        end else if (asking[c]) begin
          oldest[c] <= pending[c];
        end else begin
          oldest[c] <= stored[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window lists, heads and UW regions
  // ---------------------------------------------------------------------------
  oc_demod_window_list #(
      .Windows(Windows)
  ) u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .storing     (storing),
      .reached     (reached),
      .holds       (holds),
      .status      (status),
      .latched     (latched),
      .class_of    (class_of),
      .base        (base),
      .stored      (stored),
      .window_entry(window_entry),
      .beat_valid  (beat_valid),
      .beat_here   (beat_here),
      .start       (start),
      .sweep_here  (sweep_here),
      .free_valid  (free_valid),
      .free_entry  (free_entry),
      .answer_valid(answer_valid),
      .answer_here (answer_here),
      .answer_entry(answer_entry),
      .answer_keep (answer_keep),
      .answer_base (answer_base),
      .answer_burst(answer_burst),
      .search_open (search_open),
      .region      (region),
      .needed      (needed),
      .needed_base (needed_base),
      .pop_free    (pop_free),
      .pop_carrier (pop_carrier),
      .pop_entry   (pop_entry),
      .end_valid   (window.end_valid),
      .end_carrier (window.end_carrier),
      .end_count   (window.end_count),
      .end_status  (window.end_status),
      .shown       (shown)
  );

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      window.stored[c] = shown[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [Counters-1:0] count_next;

  always_comb begin
    count_next                = '0;
    count_next[CountBadBeats] = bad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.count <= '0;
    end else begin
      events.count <= count_next;
    end
  end

endmodule
