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

  always_ff @(posedge clk) begin
    if (take_valid) begin
      beat_carrier <= take_carrier;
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
  // storing:  beats of the window go into the ring
  // reached:  the last beat of the UW region is stored
  // ended:    the window ended, status holds why
  logic [Carriers-1:0] active;
  logic [Carriers-1:0] hit;
  logic [Carriers-1:0] storing;
  logic [Carriers-1:0] reached;
  logic [Carriers-1:0] ended;
  logic [Carriers-1:0] region_sent;
  logic [Carriers-1:0] end_sent;
  logic [Carriers-1:0] busy;
  logic [ StatusW-1:0] status        [Carriers];
  logic [ WindowW-1:0] latched       [Carriers];
  logic [  ClassW-1:0] class_of      [Carriers];
  logic [  SfTagW-1:0] window_sf     [Carriers];
  logic [ SymbolW-1:0] last_symbol   [Carriers];
  logic [  CountW-1:0] base          [Carriers];
  logic [  CountW-1:0] stored        [Carriers];

  // ---------------------------------------------------------------------------
  // Beat rules
  // ---------------------------------------------------------------------------
  logic [ OffsetW-1:0] offset;
  logic [ WindowW-1:0] beat_window;
  logic [  CountW-1:0] beat_stored;
  logic [  CountW-1:0] behind_tail;
  logic [  CountW-1:0] behind_region;
  logic                bad;
  logic                open;
  logic                contiguous;
  logic                full;
  logic                follow;
  logic                gap;
  logic                start;
  logic                store;
  logic                close_ok;
  logic                close_overrun;
  logic                lookup_room;

  assign offset = beat_symbol[OffsetW-1:0];
  assign beat_window = latched[beat_carrier];
  assign beat_stored = stored[beat_carrier];
  assign behind_tail = beat_stored - window.tail[beat_carrier];
  assign behind_region = beat_stored - base[beat_carrier];

  assign bad = beat_valid && lookup.info_present && (beat_symbol >= symbol_limit(
      lookup.info_class
  ));
  assign open = beat_valid && !bad && storing[beat_carrier];
  assign contiguous    = (beat_sf == window_sf[beat_carrier]) &&
      (beat_symbol == last_symbol[beat_carrier] + 1'b1);
  assign full = (behind_tail >= RingFull) || (busy[beat_carrier] && (behind_region >= RingFull));

  assign follow = open && contiguous;
  assign gap = open && !contiguous;

  // A window starts only on a carrier whose previous window and region are
  // finished. A start refused here leaves the record in the burst table,
  // where the bank close sweeps it out with status GAP.
  assign start         = beat_valid && !bad && lookup.info_present && !active[beat_carrier] &&
      !busy[beat_carrier] && lookup_room && (offset == WindowStart - OffsetW'(settings.cfg.window));

  assign store = (follow || start) && !full;
  assign close_ok = follow && !full && (offset == WindowLast + OffsetW'(beat_window));
  assign close_overrun = follow && full;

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
  // Lookup requests
  // ---------------------------------------------------------------------------
  // One entry per window start, kept in start order. Entries between head
  // and issue wait for their answer, those between issue and tail for the
  // burst table.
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
      lookup_tail  <= lookup_tail + LookupW'(start);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      lookup_carrier[lookup_tail[CarrierW-1:0]] <= beat_carrier;
      lookup_sf[lookup_tail[CarrierW-1:0]]      <= beat_sf;
      lookup_slot[lookup_tail[CarrierW-1:0]]    <= beat_symbol[SymbolW-1:OffsetW];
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
  // Superframe sweep
  // ---------------------------------------------------------------------------
  // Windows left open two superframes behind the input are closed with GAP,
  // one carrier per cycle.
  logic [CarrierW-1:0] sweep_index;
  logic [  SfTagW-1:0] sweep_behind;
  logic                sweep;

  assign sweep_behind = cur_sf - window_sf[sweep_index];
  assign sweep = cur_valid && storing[sweep_index] && (sweep_behind >= SfTagW'(2)) &&
      !sweep_behind[SfTagW-1] && !(beat_valid && (beat_carrier == sweep_index)) &&
      !(region.done && (region.done_carrier == sweep_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_index <= '0;
    end else begin
      sweep_index <= sweep_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Region and end server
  // ---------------------------------------------------------------------------
  logic [Carriers-1:0] push_due;
  logic [Carriers-1:0] end_due;
  logic                push;
  logic [CarrierW-1:0] push_carrier;
  logic                close;
  logic [CarrierW-1:0] close_carrier;

  assign push_due = active & hit & ~region_sent & (reached | ended);
  assign end_due  = active & hit & ended & ~end_sent;

  always_comb begin
    push          = 1'b0;
    push_carrier  = '0;
    close         = 1'b0;
    close_carrier = '0;
    for (int c = Carriers - 1; c >= 0; c--) begin
      if (push_due[c]) begin
        push         = 1'b1;
        push_carrier = CarrierW'(c);
      end
      if (end_due[c]) begin
        close         = 1'b1;
        close_carrier = CarrierW'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.end_valid <= 1'b0;
    end else begin
      window.end_valid <= close;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      window.end_carrier <= close_carrier;
      window.end_count   <= stored[close_carrier];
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
      for (int c = 0; c < Carriers; c++) begin
        stored[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        logic beat_here;
        logic answer_here;
        logic done_here;
        logic push_here;
        logic close_here;
        logic closing;

        beat_here   = beat_valid && (beat_carrier == CarrierW'(c));
        answer_here = answer_valid && (answer_carrier == CarrierW'(c));
        done_here   = region.done && (region.done_carrier == CarrierW'(c));
        push_here   = push && (push_carrier == CarrierW'(c));
        close_here  = close && (close_carrier == CarrierW'(c));
        closing     = beat_here && (gap || close_ok || close_overrun);

        // Window start
        if (beat_here && start) begin
          active[c]      <= 1'b1;
          hit[c]         <= 1'b0;
          storing[c]     <= !full;
          reached[c]     <= 1'b0;
          ended[c]       <= full;
          region_sent[c] <= 1'b0;
          end_sent[c]    <= 1'b0;
          status[c]      <= full ? StatusOverrun : StatusOk;
          latched[c]     <= settings.cfg.window;
          class_of[c]    <= lookup.info_class;
          window_sf[c]   <= beat_sf;
          last_symbol[c] <= beat_symbol;
          base[c]        <= stored[c];
        end

        // Beats of an open window
        if (beat_here && store) begin
          stored[c]      <= stored[c] + 1'b1;
          last_symbol[c] <= beat_symbol;
        end
        if (beat_here && follow && !full && (offset == RegionLast + OffsetW'(beat_window))) begin
          reached[c] <= 1'b1;
        end
        if (closing) begin
          storing[c] <= 1'b0;
          ended[c]   <= 1'b1;
          status[c]  <= gap ? StatusGap : (close_overrun ? StatusOverrun : StatusOk);
        end else if (done_here && !region.done_detected && storing[c]) begin
          storing[c] <= 1'b0;
          ended[c]   <= 1'b1;
          status[c]  <= StatusMissed;
        end else if (sweep && (sweep_index == CarrierW'(c))) begin
          storing[c] <= 1'b0;
          ended[c]   <= 1'b1;
          status[c]  <= StatusGap;
        end

        // Lookup answer: a miss or a burst without reservation drops the
        // window and the beats stored for it
        if (answer_here && answer_keep) begin
          hit[c] <= 1'b1;
        end
        if (answer_here && answer_drop) begin
          active[c]  <= 1'b0;
          storing[c] <= 1'b0;
          stored[c]  <= base[c];
        end

        // Region and end sent
        if (push_here) begin
          region_sent[c] <= 1'b1;
          busy[c]        <= 1'b1;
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
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      window.stored[c] = stored[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Burst store
  // ---------------------------------------------------------------------------
  // The burst of a window stays here from its answer to its region, since a
  // carrier's next window cannot start while its region is out.
  logic pop;
  logic [ClassW-1:0] pop_class;
  logic [CarrierW-1:0] pop_carrier;
  burst_t stored_burst;

  oc_ram_1r1w #(
      .Depth(Carriers),
      .Width($bits(burst_t))
  ) u_bursts (
      .clk  (clk),
      .re   (pop),
      .raddr(pop_carrier),
      .rdata(stored_burst),
      .we   (answer_keep),
      .waddr(answer_carrier),
      .wdata(answer_burst)
  );

  // ---------------------------------------------------------------------------
  // Region queue
  // ---------------------------------------------------------------------------
  logic [ClassW-1:0] push_class;

  assign push_class = class_of[push_carrier];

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
  // Region output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (pop) begin
      region.carrier <= pop_carrier;
      region.base    <= base[pop_carrier];
      region.window  <= latched[pop_carrier];
      region.skip    <= !reached[pop_carrier];
    end
  end

  assign region.burst = stored_burst;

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
