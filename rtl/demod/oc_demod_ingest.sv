// =============================================================================
// oc_demod_ingest.sv : sample intake, burst windows and UW region queue
// =============================================================================

module oc_demod_ingest
  import oc_demod_pkg::*;
#(
    localparam int unsigned LookupW = $clog2(Carriers) + 1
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

  // Lowest carrier of a set, one-hot, from a prefix of ORs
  function automatic logic [Carriers-1:0] lowest(input logic [Carriers-1:0] due);
    logic [Carriers-1:0] below;
    below = due;
    for (int distance = 1; distance < Carriers; distance = distance * 2) begin
      below = below | (below << distance);
    end
    return due & ~(below << 1);
  endfunction

  function automatic logic [CarrierW-1:0] index_of(input logic [Carriers-1:0] one_hot);
    logic [CarrierW-1:0] index;
    index = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (one_hot[c]) begin
        index = index | CarrierW'(c);
      end
    end
    return index;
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
  // Window state
  // ---------------------------------------------------------------------------
  // active:   a window exists, from its start until its end and region are sent
  // hit:      the lookup answered with a burst that could reserve
  // storing:  beats of the open window go into the ring, the held start's
  //           window while one is held
  // reached:  the last beat of the UW region is stored
  // ended:    the window ended, status holds why
  // turn:     half of the burst store that holds the window's burst
  // held:     a window start waits for the last window to send its region and
  //           end, with its own base, W, class, reached flag and status
  logic [Carriers-1:0] active;
  logic [Carriers-1:0] hit;
  logic [Carriers-1:0] storing;
  logic [Carriers-1:0] reached;
  logic [Carriers-1:0] ended;
  logic [Carriers-1:0] region_sent;
  logic [Carriers-1:0] end_sent;
  logic [Carriers-1:0] busy;
  logic [Carriers-1:0] turn;
  logic [Carriers-1:0] held;
  logic [Carriers-1:0] held_reached;
  logic [ StatusW-1:0] status           [Carriers];
  logic [ WindowW-1:0] latched          [Carriers];
  logic [  ClassW-1:0] class_of         [Carriers];
  logic [  SfTagW-1:0] window_sf        [Carriers];
  logic [ SymbolW-1:0] next_symbol      [Carriers];
  logic [  CountW-1:0] base             [Carriers];
  logic [  CountW-1:0] stored           [Carriers];
  logic [  CountW-1:0] shown            [Carriers];
  logic [  CountW-1:0] held_base        [Carriers];
  logic [ WindowW-1:0] held_window      [Carriers];
  logic [  ClassW-1:0] held_class       [Carriers];
  logic [ StatusW-1:0] held_status      [Carriers];

  // Fields of the region in the queue or the UW engine, from its push
  typedef struct packed {
    logic [CountW-1:0]  base;
    logic [WindowW-1:0] window;
    logic               skip;
    logic [StatusW-1:0] status;
    logic               turn;
  } region_entry_t;

  region_entry_t entry[Carriers];

  // ---------------------------------------------------------------------------
  // Beat rules
  // ---------------------------------------------------------------------------
  logic [ OffsetW-1:0] offset;
  logic [ WindowW-1:0] beat_window;
  logic [  CountW-1:0] beat_stored;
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
  logic                restart;
  logic                hold;
  logic                replace;
  logic                store;
  logic                at_region_last;
  logic                at_window_last;
  logic                lookup_room;

  logic                beat_storing;
  logic [  SfTagW-1:0] beat_window_sf;
  logic [ SymbolW-1:0] beat_next_symbol;
  logic                beat_free;
  logic                beat_cuttable;
  logic                beat_held;
  logic [  CountW-1:0] beat_held_base;
  logic                beat_region_sent;
  logic [  CountW-1:0] beat_base;
  logic [  ClassW-1:0] beat_class;
  logic                beat_turn;

  // A carrier is free for a start when its last window has sent its region
  // and end or was dropped, and cuttable when its open window has its answer
  // and has either sent its region or can still send a skipped one at once.
  // The W that bounds the open window is the held start's while one is held.
  always_comb begin
    beat_window      = '0;
    beat_stored      = '0;
    beat_storing     = 1'b0;
    beat_window_sf   = '0;
    beat_next_symbol = '0;
    beat_free        = 1'b0;
    beat_cuttable    = 1'b0;
    beat_held        = 1'b0;
    beat_held_base   = '0;
    beat_region_sent = 1'b0;
    beat_base        = '0;
    beat_class       = '0;
    beat_turn        = 1'b0;
    for (int c = 0; c < Carriers; c++) begin
      if (beat_here[c]) begin
        beat_window      = beat_window | (held[c] ? held_window[c] : latched[c]);
        beat_stored      = beat_stored | stored[c];
        beat_storing     = beat_storing | storing[c];
        beat_window_sf   = beat_window_sf | window_sf[c];
        beat_next_symbol = beat_next_symbol | next_symbol[c];
        beat_free        = beat_free | !active[c];
        beat_cuttable    = beat_cuttable | (hit[c] && (region_sent[c] || (!reached[c] && !busy[c])));
        beat_held        = beat_held | held[c];
        beat_held_base   = beat_held_base | held_base[c];
        beat_region_sent = beat_region_sent | region_sent[c];
        beat_base        = beat_base | base[c];
        beat_class       = beat_class | class_of[c];
        beat_turn        = beat_turn | turn[c];
      end
    end
  end

  // Whether each carrier's ring is full is worked out for all carriers, and
  // the beat's carrier picks its bit, so that no subtraction follows the
  // carrier's state read. The region term takes the queued region's own base,
  // because the carrier's window can already be the next one.
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      logic [CountW-1:0] behind_tail;
      logic [CountW-1:0] behind_region;
      behind_tail   = stored[c] - window.tail[c];
      behind_region = stored[c] - entry[c].base;
      ring_full[c]  = (behind_tail >= RingFull) || (busy[c] && (behind_region >= RingFull));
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

  // Every beat at offset 16 - W of a carrier with a list opens a window. It
  // starts at once on a free carrier or as a cut, and is held otherwise: its
  // beats are stored, and its window state and lookup wait until the last
  // window has sent its region and end. A second opening before that takes
  // the held start's place and gives its beats back, so the earlier record
  // stays in the burst table for the bank close.
  assign at_start = offset == WindowStart - OffsetW'(settings.cfg.window);
  assign opening = beat_valid && !bad && lookup.info_present && at_start && !follow;
  assign start = opening && lookup_room && !beat_held && (beat_free || (beat_cuttable && gap));
  assign restart = start && gap;
  assign hold = opening && !start;
  assign replace = opening && beat_held;

  assign store = (follow || opening) && !full;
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
      ring_addr    <= replace ? beat_held_base[RingAddrW-1:0] : beat_stored[RingAddrW-1:0];
      ring_data    <= beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Superframe sweep
  // ---------------------------------------------------------------------------
  // Windows left open two superframes behind the input are closed with GAP,
  // one carrier per cycle.
  logic [CarrierW-1:0] sweep_index;
  logic [  SfTagW-1:0] sweep_behind;
  logic                sweep;
  logic [Carriers-1:0] sweep_here;

  assign sweep_behind = cur_sf - window_sf[sweep_index];
  assign sweep = cur_valid && storing[sweep_index] && (sweep_behind >= SfTagW'(2)) &&
      !sweep_behind[SfTagW-1] && !(beat_valid && (beat_carrier == sweep_index)) &&
      !(region.done && (region.done_carrier == sweep_index));

  // The swept carrier is also kept one-hot, so that the promotion pick below
  // starts from a register and not from a decode of the index.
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
  // Promotion of held starts
  // ---------------------------------------------------------------------------
  // One held start per cycle takes the window state and makes its lookup. It
  // waits in a cycle with a beat at offset 16 - W, which can start a window
  // and so takes the lookup queue, and while its own carrier has a beat or is
  // the one the sweep looks at. Its slot is that of its next symbol index,
  // which stays inside the slot up to the window's last beat.
  logic [Carriers-1:0] promote_due;
  logic [Carriers-1:0] promote_first;
  logic                promote;
  logic [CarrierW-1:0] promote_carrier;
  logic [  SfTagW-1:0] promote_sf;
  logic [   SlotW-1:0] promote_slot;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      promote_due[c] = held[c] && !active[c] && !(beat_valid && beat_here[c]) && !sweep_here[c];
    end
  end

  assign promote_first   = lowest(promote_due);
  assign promote         = (promote_due != '0) && !(beat_valid && at_start) && lookup_room;
  assign promote_carrier = index_of(promote_first);

  always_comb begin
    promote_sf   = '0;
    promote_slot = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (promote_first[c]) begin
        promote_sf   = promote_sf | window_sf[c];
        promote_slot = promote_slot | next_symbol[c][SymbolW-1:OffsetW];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup requests
  // ---------------------------------------------------------------------------
  // One entry per window start or promotion, kept in that order. Entries
  // between head and issue wait for their answer, those between issue and
  // tail for the burst table.
  logic [CarrierW-1:0] lookup_carrier[Carriers];
  logic [  SfTagW-1:0] lookup_sf     [Carriers];
  logic [   SlotW-1:0] lookup_slot   [Carriers];
  logic [ LookupW-1:0] lookup_head;
  logic [ LookupW-1:0] lookup_issue;
  logic [ LookupW-1:0] lookup_tail;
  logic [CarrierW-1:0] issue_index;
  logic                request_take;

  assign lookup_room        = (lookup_tail - lookup_head) != LookupW'(Carriers);
  assign issue_index        = lookup_issue[CarrierW-1:0];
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
      lookup_tail  <= lookup_tail + LookupW'(start || promote);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      lookup_carrier[lookup_tail[CarrierW-1:0]] <= beat_carrier;
      lookup_sf[lookup_tail[CarrierW-1:0]]      <= beat_sf;
      lookup_slot[lookup_tail[CarrierW-1:0]]    <= beat_symbol[SymbolW-1:OffsetW];
    end else if (promote) begin
      lookup_carrier[lookup_tail[CarrierW-1:0]] <= promote_carrier;
      lookup_sf[lookup_tail[CarrierW-1:0]]      <= promote_sf;
      lookup_slot[lookup_tail[CarrierW-1:0]]    <= promote_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup answers
  // ---------------------------------------------------------------------------
  logic                  answer_valid;
  logic                  answer_hit;
  logic   [CarrierW-1:0] answer_carrier;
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
      answer_carrier <= lookup_carrier[lookup_head[CarrierW-1:0]];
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
  // Region and end server
  // ---------------------------------------------------------------------------
  // The lowest carrier due is served first. Its choice is kept one-hot, so
  // that the class and the state updates need no decode.
  logic [Carriers-1:0] push_due;
  logic [Carriers-1:0] end_due;
  logic [Carriers-1:0] push_first;
  logic [Carriers-1:0] close_first;
  logic                serve;
  logic                push;
  logic [CarrierW-1:0] push_carrier;
  logic                close;
  logic [CarrierW-1:0] close_carrier;

  // A carrier's next region waits until the skipped region of a cut window
  // has been searched
  assign push_due      = active & hit & ~region_sent & (reached | ended) & ~busy;
  assign end_due       = active & hit & ended & ~end_sent;
  assign push_first    = lowest(push_due);
  assign close_first   = lowest(end_due);
  assign serve         = push_due != '0;
  assign close         = end_due != '0;
  assign close_carrier = index_of(close_first);

  // Old window of a cut, held for one cycle. In that cycle the pipeline is
  // shown the new window's base as the carrier's stored count, so that it has
  // the old window's end before it can read the new window's first beat. The
  // old fields are taken at every beat to keep the late start off their
  // enables. hidden selects the shown count, for that cycle and while a start
  // is held, and cut_region marks a skipped region, so that each keeps a
  // small load.
  logic [Carriers-1:0] hidden;
  logic [Carriers-1:0] cut_region;
  logic                cut_push;
  logic [CarrierW-1:0] cut_carrier;
  logic [  CountW-1:0] cut_base;
  logic [ WindowW-1:0] cut_window;
  logic [  ClassW-1:0] cut_class;
  logic                cut_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hidden     <= '0;
      cut_region <= '0;
      cut_push   <= 1'b0;
    end else begin
      hidden     <= ((restart || hold) ? beat_here : '0) | (held & ~(promote ? promote_first : '0));
      cut_region <= (restart && !beat_region_sent) ? beat_here : '0;
      cut_push   <= restart && !beat_region_sent;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      cut_carrier <= beat_carrier;
      cut_base    <= beat_base;
      cut_window  <= beat_window;
      cut_class   <= beat_class;
      cut_turn    <= beat_turn;
    end
  end

  // The cut's skipped region goes ahead of the regions due
  assign push         = cut_push || serve;
  assign push_carrier = cut_push ? cut_carrier : index_of(push_first);

  // The cut's end goes ahead of the ends due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.end_valid <= 1'b0;
    end else begin
      window.end_valid <= close || restart;
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      window.end_carrier <= beat_carrier;
      window.end_count   <= beat_stored;
      window.end_status  <= StatusGap;
    end else if (close) begin
      window.end_carrier <= close_carrier;
      window.end_count   <= shown[close_carrier];
      window.end_status  <= status[close_carrier];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-carrier state update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= '0;
      hit         <= '0;
      storing     <= '0;
      reached     <= '0;
      ended       <= '0;
      region_sent <= '0;
      end_sent    <= '0;
      busy        <= '0;
      turn        <= '0;
      held        <= '0;
      for (int c = 0; c < Carriers; c++) begin
        stored[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        logic beat_now;
        logic answer_here;
        logic done_here;
        logic push_here;
        logic close_here;
        logic promote_here;
        logic full_here;
        logic closing;

        // The carrier's own full bit stands for full here, so that the ring
        // check is not gathered and spread again before the update.
        beat_now     = beat_valid && beat_here[c];
        full_here    = ring_full[c];
        answer_here  = answer_valid && (answer_carrier == CarrierW'(c));
        done_here    = region.done && (region.done_carrier == CarrierW'(c));
        push_here    = push_first[c] && !cut_push;
        close_here   = close_first[c] && !restart;
        promote_here = promote_first[c] && promote;
        closing      = beat_now && (gap || (follow && (full_here || at_window_last)));

        // Beats of an open window, which is the held start's while one is held
        if (beat_now && (follow || opening) && !full_here) begin
          stored[c]      <= stored[c] + 1'b1;
          next_symbol[c] <= beat_symbol + 1'b1;
        end
        if (beat_now && follow && !full_here && at_region_last) begin
          if (held[c]) begin
            held_reached[c] <= 1'b1;
          end else begin
            reached[c] <= 1'b1;
          end
        end
        if (closing) begin
          storing[c] <= 1'b0;
          if (held[c]) begin
            held_status[c] <= gap ? StatusGap : (full_here ? StatusOverrun : StatusOk);
          end else begin
            ended[c]  <= 1'b1;
            status[c] <= gap ? StatusGap : (full_here ? StatusOverrun : StatusOk);
          end
        end else if (done_here && !region.done_detected && storing[c] && region_sent[c] &&
                     !held[c]) begin
          storing[c] <= 1'b0;
          ended[c]   <= 1'b1;
          status[c]  <= StatusMissed;
        end else if (sweep && (sweep_index == CarrierW'(c))) begin
          storing[c] <= 1'b0;
          if (held[c]) begin
            held_status[c] <= StatusGap;
          end else begin
            ended[c]  <= 1'b1;
            status[c] <= StatusGap;
          end
        end

        // Window start. It comes after the end of the window that it cuts, so
        // that the end need not wait for the start decision.
        if (beat_now && start) begin
          active[c]      <= 1'b1;
          hit[c]         <= 1'b0;
          storing[c]     <= !full_here;
          reached[c]     <= 1'b0;
          ended[c]       <= full_here;
          region_sent[c] <= 1'b0;
          end_sent[c]    <= 1'b0;
          status[c]      <= full_here ? StatusOverrun : StatusOk;
          turn[c]        <= !turn[c];
          latched[c]     <= settings.cfg.window;
          class_of[c]    <= lookup.info_class;
          window_sf[c]   <= beat_sf;
          next_symbol[c] <= beat_symbol + 1'b1;
          base[c]        <= stored[c];
          held_base[c]   <= stored[c];
        end

        // Lookup answer: a miss or a burst without reservation drops the
        // window and gives its half of the burst store back. The beats stored
        // for it are taken back unless a held start has stored beats after
        // them. A beat at offset 16 - W in the same cycle may be such a start.
        // The early offset test stands for it, so that the late start decision
        // stays off the stored count's select, and otherwise only leaves the
        // dropped beats unused in the ring.
        if (answer_here && answer_keep) begin
          hit[c] <= 1'b1;
        end
        if (answer_here && answer_drop) begin
          active[c] <= 1'b0;
          turn[c]   <= !turn[c];
          if (!held[c]) begin
            storing[c] <= 1'b0;
            if (!(beat_now && at_start)) begin
              stored[c] <= base[c];
            end
          end
        end

        // Held start. One that takes the place of another gives the earlier
        // one's beats back and stores its own from the same base.
        if (beat_now && hold) begin
          held[c]         <= 1'b1;
          held_reached[c] <= 1'b0;
          held_status[c]  <= full_here ? StatusOverrun : StatusOk;
          held_window[c]  <= settings.cfg.window;
          held_class[c]   <= lookup.info_class;
          storing[c]      <= !full_here;
          window_sf[c]    <= beat_sf;
          next_symbol[c]  <= beat_symbol + 1'b1;
          if (held[c]) begin
            stored[c] <= held_base[c] + CountW'(!full_here);
          end else begin
            held_base[c] <= stored[c];
          end
        end

        // Region and end sent
        if (push_here) begin
          region_sent[c] <= 1'b1;
          busy[c]        <= 1'b1;
        end else if (cut_region[c]) begin
          busy[c] <= 1'b1;
        end else if (done_here) begin
          busy[c] <= 1'b0;
        end
        if (close_here) begin
          end_sent[c] <= 1'b1;
        end
        if (active[c] && hit[c] && (region_sent[c] || push_here) && (end_sent[c] || close_here))
        begin
          active[c] <= 1'b0;
        end

        // Promotion of the held start, whose window can already have reached
        // its UW region or ended
        if (promote_here) begin
          held[c]        <= 1'b0;
          active[c]      <= 1'b1;
          hit[c]         <= 1'b0;
          reached[c]     <= held_reached[c];
          ended[c]       <= !storing[c];
          region_sent[c] <= 1'b0;
          end_sent[c]    <= 1'b0;
          status[c]      <= held_status[c];
          turn[c]        <= !turn[c];
          latched[c]     <= held_window[c];
          class_of[c]    <= held_class[c];
          base[c]        <= held_base[c];
        end
      end
    end
  end

  // While a start is held the pipeline is shown its base, so that an end the
  // last window has still to send is never behind a count shown before it. A
  // start copies its base there too, for the cycle after a cut.
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      shown[c] = hidden[c] ? held_base[c] : stored[c];
      window.stored[c] = shown[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Burst store
  // ---------------------------------------------------------------------------
  // The burst of a window stays here from its answer to its region. A
  // carrier's windows take turns in two halves, because a window can be
  // answered while the last window's region is queued.
  logic pop;
  logic [ClassW-1:0] pop_class;
  logic [CarrierW-1:0] pop_carrier;
  logic answer_turn;
  burst_t stored_burst[2];

  assign answer_turn = turn[answer_carrier];

  for (genvar half = 0; half < 2; half++) begin : g_bursts
    oc_ram_1r1w #(
        .Depth(Carriers),
        .Width($bits(burst_t))
    ) u_bursts (
        .clk  (clk),
        .re   (pop),
        .raddr(pop_carrier),
        .rdata(stored_burst[half]),
        .we   (answer_keep && (answer_turn == 1'(half))),
        .waddr(answer_carrier),
        .wdata(answer_burst)
    );
  end

  // ---------------------------------------------------------------------------
  // Region queue
  // ---------------------------------------------------------------------------
  logic [ClassW-1:0] push_class;

  always_comb begin
    push_class = cut_push ? cut_class : '0;
    for (int c = 0; c < Carriers; c++) begin
      if (push_first[c] && !cut_push) begin
        push_class = push_class | class_of[c];
      end
    end
  end

  oc_demod_region_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_carrier(push_carrier),
      .push_class  (push_class),
      .pop         (pop),
      .pop_carrier (pop_carrier),
      .pop_class   (pop_class),
      .out_valid   (region.valid),
      .out_ready   (region.ready)
  );

  // ---------------------------------------------------------------------------
  // Region entries
  // ---------------------------------------------------------------------------
  // A region's fields are kept from its push, since the carrier's next window
  // can start while the region is queued. Each carrier writes its own entry
  // from its own state, so that the push needs no address decode.
  region_entry_t region_entry;

  always_ff @(posedge clk) begin
    for (int c = 0; c < Carriers; c++) begin
      if (cut_region[c]) begin
        entry[c].base   <= cut_base;
        entry[c].window <= cut_window;
        entry[c].skip   <= 1'b1;
        entry[c].status <= StatusGap;
        entry[c].turn   <= cut_turn;
      end else if (push_first[c] && !cut_push) begin
        entry[c].base   <= base[c];
        entry[c].window <= latched[c];
        entry[c].skip   <= !reached[c];
        entry[c].status <= status[c];
        entry[c].turn   <= turn[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      region_entry <= entry[pop_carrier];
    end
  end

  // ---------------------------------------------------------------------------
  // Region output
  // ---------------------------------------------------------------------------
  burst_t region_burst;

  always_ff @(posedge clk) begin
    if (pop) begin
      region.carrier <= pop_carrier;
    end
  end

  assign region.base   = region_entry.base;
  assign region.window = region_entry.window;
  assign region.skip   = region_entry.skip;

  // A skipped burst is settled by its window's end (GAP or OVERRUN), and the
  // pipeline writes its header and trailer with the status of its entry
  always_comb begin
    region_burst = stored_burst[region_entry.turn];
    if (region_entry.skip) begin
      region_burst.status = region_entry.status;
    end
  end

  assign region.burst = region_burst;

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
