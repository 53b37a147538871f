// =============================================================================
// oc_demod_cover.sv : test plan cover points of the demodulator
// =============================================================================

module oc_demod_cover
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Windows     = 256,
    localparam int unsigned EntryW      = $clog2(Windows),
    localparam int unsigned Banks       = ListSuperframes,
    localparam int unsigned BankW       = $clog2(Banks),
    localparam int unsigned MarkWords   = TableSlots / 64,
    localparam int unsigned MarkAddrW   = $clog2(MarkWords),
    localparam int unsigned TableEntryW = 1 + TidW + ModcodW
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic [TuserW-1:0] s_sample_tuser,
    input logic              s_sample_tvalid,
    input logic              s_sample_tready,
    input logic [      63:0] s_list_tdata,
    input logic              s_list_tlast,
    input logic              s_list_tvalid,
    input logic              s_list_tready,
    input logic [      63:0] m_burst_tdata,
    input logic              m_burst_tlast,
    input logic              m_burst_tvalid,
    input logic              m_burst_tready,

    // Input superframe
    input logic              cur_valid,
    input logic [SfTagW-1:0] cur_sf,

    // Registers
    input logic                write_fire,
    input logic                write_ok,
    input logic                write_refused,
    input logic [AxiAddrW-1:0] write_addr,
    input logic [ WindowW-1:0] window,

    // Windows, rings and the region queue
    input logic                beat_valid,
    input logic [Carriers-1:0] beat_here,
    input logic                window_start,
    input logic [Carriers-1:0] window_active,
    input logic [Carriers-1:0] window_searched,
    input logic [  CountW-1:0] window_base          [Carriers],
    input logic                answer_keep,
    input logic                answer_drop,
    input logic [CarrierW-1:0] answer_carrier,
    input logic [Carriers-1:0] answer_own,
    input logic [  CountW-1:0] answer_base,
    input logic [Carriers-1:0] give_back,
    input logic [Carriers-1:0] region_busy,
    input logic [  CountW-1:0] ring_stored          [Carriers],
    input logic [  CountW-1:0] ring_tail            [Carriers],
    input logic [  CountW-1:0] ring_oldest          [Carriers],
    input logic [Carriers-1:0] pipeline_holding,
    input logic [         7:0] region_lists,
    input logic                region_done,
    input logic [CarrierW-1:0] region_done_carrier,
    input logic                region_done_detected,
    input logic [Carriers-1:0] region_waiting,

    // Window lists and the pool
    input logic [Carriers-1:0] list_loaded,
    input logic [Carriers-1:0] list_single,
    input logic [  EntryW-1:0] list_last    [Carriers],
    input logic [  EntryW-1:0] head_next    [Carriers],
    input logic [Carriers-1:0] head_open,
    input logic [Carriers-1:0] head_sent,
    input logic [Carriers-1:0] head_reached,
    input logic [Carriers-1:0] head_ended,
    input logic [Carriers-1:0] head_refill,
    input logic [ Windows-1:0] pool_free,

    // Demapper input
    input logic                         symbol_valid,
    input beat_kind_e                   symbol_kind,
    input logic       [ModulationW-1:0] modulation,

    // Output events
    input logic [Counters-1:0] out_count,

    // Burst table lookups, by stage
    input logic                                  lookup_valid,
    input logic                                  lookup_ready,
    input logic                                  lookup_take,
    input logic                                  l1_valid,
    input logic                                  l2_valid,
    input logic                                  l2_after,
    input logic                                  l2_found,
    input logic                                  l2_present,
    input logic                 [     SlotW-1:0] l2_slot,
    input logic                 [    ClassW-1:0] l2_class,
    input logic                                  l3_valid,
    input logic                                  l3_read,
    input logic                                  l3_forward,
    input logic                                  l3_mark,
    input logic                 [     BankW-1:0] l3_bank,
    input logic                 [TableAddrW-1:0] l3_addr,
    input logic [Banks-1:0][MarkWords-1:0]       marks_valid,
    input logic                                  l4_record,
    input logic                                  l4_forward,

    // Burst table writes
    input logic                   record_store,
    input logic                   record_below,
    input logic                   record_odd,
    input logic                   record_late,
    input logic [TableEntryW-1:0] low_entry,

    // Bank close
    input logic                   sweep_read,
    input logic [   CarrierW-1:0] sweep_carrier,
    input logic [TableEntryW-1:0] sweep_entry,
    input logic                   sweep_looked,
    input logic                   sweep_push,
    input logic                   bank_free,
    input logic [      BankW-1:0] bank_free_index
);

  localparam logic [AxiAddrW-1:0] RegWindow = 12'h010;
  localparam logic [SfTagW-1:0] HoldAhead = SfTagW'(ListSuperframes);

  // Four occupancy classes of 32 beats, the top one above 96 beats
  localparam logic [CountW-1:0] RingTopClass = CountW'(3 * RingDepth / 4);

  // ---------------------------------------------------------------------------
  // Trailers
  // ---------------------------------------------------------------------------
  logic               trailer_take;
  logic [StatusW-1:0] trailer_status;

  assign trailer_take   = m_burst_tvalid && m_burst_tready && m_burst_tlast &&
      (m_burst_tdata[63:62] == KindTrailer);
  assign trailer_status = m_burst_tdata[61:59];

  // ---------------------------------------------------------------------------
  // List headers
  // ---------------------------------------------------------------------------
  logic              list_first;
  logic [SfTagW-1:0] list_ahead;
  logic              list_held_far;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_first <= 1'b1;
    end else if (s_list_tvalid && s_list_tready) begin
      list_first <= s_list_tlast;
    end
  end

  assign list_ahead = s_list_tdata[32+:SfTagW] - cur_sf;
  assign list_held_far = s_list_tvalid && !s_list_tready && list_first &&
      (s_list_tdata[63:60] == 4'd1) && cur_valid && !list_ahead[SfTagW-1] &&
      (list_ahead >= HoldAhead);

  // ---------------------------------------------------------------------------
  // Ring occupancy
  // ---------------------------------------------------------------------------
  // From the oldest beat still needed to the newest stored
  logic [Carriers-1:0] ring_top;
  logic                tail_unread;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      logic [CountW-1:0] behind;
      behind      = ring_stored[c] - ring_oldest[c];
      ring_top[c] = behind > RingTopClass;
    end
  end

  // A burst kept, while still the open window, before the pipeline has read
  // the beats of the window ahead of it
  assign tail_unread = answer_keep && answer_own[answer_carrier] &&
      (ring_tail[answer_carrier] != window_base[answer_carrier]);

  // ---------------------------------------------------------------------------
  // Window lists and the pool
  // ---------------------------------------------------------------------------
  // A loaded head that is not alone keeps the second window's entry in its
  // flops, so the list holds three or more windows when that is not the last.
  logic [Carriers-1:0] list_three;
  logic [Carriers-1:0] push_held;
  logic                head_cut;
  logic                miss_unsearched;
  logic                drop_behind;
  logic                pool_32_used;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      list_three[c] = list_loaded[c] && !list_single[c] && (head_next[c] != list_last[c]);
    end
  end

  assign head_cut = beat_valid && window_start &&
      ((beat_here & head_open & window_active) != '0);

  assign miss_unsearched = region_done && !region_done_detected &&
      window_active[region_done_carrier] && !window_searched[region_done_carrier];

  assign drop_behind = answer_drop && (answer_own == '0);

  // A window without a burst whose beats could not be given back, because
  // its answer came after its carrier's next start, and whose first beat the
  // oldest needed count then passes while the pipeline held no burst of the
  // carrier. The count is a cycle old, so the pipeline is taken a cycle old
  // as well.
  logic [Carriers-1:0] late_drop;
  logic [  CountW-1:0] late_base      [Carriers];
  logic [Carriers-1:0] holding_before;
  logic [Carriers-1:0] late_passed;
  logic                released_by_age;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      logic [CountW-1:0] ahead;
      ahead          = ring_oldest[c] - late_base[c];
      late_passed[c] = late_drop[c] && (ahead != '0) && !ahead[CountW-1];
    end
  end

  assign released_by_age = (late_passed & ~holding_before) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_drop      <= '0;
      holding_before <= '0;
    end else begin
      holding_before <= pipeline_holding;
      for (int c = 0; c < Carriers; c++) begin
        if (late_passed[c]) begin
          late_drop[c] <= 1'b0;
        end else if (answer_drop && (answer_carrier == CarrierW'(c)) && !give_back[c] &&
                     !late_drop[c]) begin
          late_drop[c] <= 1'b1;
          late_base[c] <= answer_base;
        end
      end
    end
  end

  // Due for a region push in every respect but the waiting estimate
  assign push_held = list_loaded & ~head_sent & (head_reached | head_ended) & ~region_busy &
      region_waiting;

  assign pool_32_used = $countones(~pool_free) >= 32;

  // ---------------------------------------------------------------------------
  // Sample superframes
  // ---------------------------------------------------------------------------
  logic sf_wrap;

  assign sf_wrap = s_sample_tvalid && s_sample_tready && cur_valid && (cur_sf == 8'hFF) &&
      (s_sample_tuser[CarrierW+:SfTagW] == 8'h00);

  // ---------------------------------------------------------------------------
  // Burst table lookups
  // ---------------------------------------------------------------------------
  logic             start_repeated;
  logic             mark_write;
  logic             mark_first;
  logic [Banks-1:0] bank_reused;

  // A start at or behind the carrier's last one, of a slot that would
  // otherwise be read
  assign start_repeated = l2_valid && !l2_after && l2_found && l2_present &&
      (l2_slot < class_slots(l2_class));

  assign mark_write = l3_valid && l3_mark;
  assign mark_first = !marks_valid[l3_bank][l3_addr[TableAddrW-1-:MarkAddrW]];

  // Banks freed at least once, whose marks arrays hold old words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_reused <= '0;
    end else if (bank_free) begin
      bank_reused[bank_free_index] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst table writes
  // ---------------------------------------------------------------------------
  // A record below the write pointer is the odd slot of the pair written
  // last, so the record stored before it is that pair's even slot.
  logic pair_rewrite;
  logic even_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      even_late <= 1'b0;
    end else if (record_store) begin
      even_late <= record_late && !record_odd;
    end
  end

  assign pair_rewrite = record_store && record_below && record_odd;

  // ---------------------------------------------------------------------------
  // Bank close
  // ---------------------------------------------------------------------------
  // A GAP record of the carrier under sweep, followed by a looked-up slot of
  // the same carrier: the record's slot was skipped by its lookups.
  logic                gap_sent;
  logic [CarrierW-1:0] gap_carrier;
  logic                close_skipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_sent    <= 1'b0;
      gap_carrier <= '0;
    end else if (bank_free) begin
      gap_sent <= 1'b0;
    end else if (sweep_push) begin
      gap_sent    <= 1'b1;
      gap_carrier <= sweep_carrier;
    end
  end

  assign close_skipped = sweep_read && sweep_looked && gap_sent && (gap_carrier == sweep_carrier);

  // ---------------------------------------------------------------------------
  // Trailer status codes
  // ---------------------------------------------------------------------------
  // Every value gets its own named property because a generate loop of cover
  // properties collapses into one point in the coverage database.
  c_trailer_ok :
  cover property (@(posedge clk) disable iff (!rst_n) trailer_take && trailer_status == StatusOk);

  c_trailer_missed :
  cover property (@(posedge clk) disable iff (!rst_n)
      trailer_take && trailer_status == StatusMissed);

  c_trailer_late :
  cover property (@(posedge clk) disable iff (!rst_n) trailer_take && trailer_status == StatusLate);

  c_trailer_gap :
  cover property (@(posedge clk) disable iff (!rst_n) trailer_take && trailer_status == StatusGap);

  c_trailer_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      trailer_take && trailer_status == StatusOverrun);

  c_trailer_no_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
      trailer_take && trailer_status == StatusNoEpoch);

  // ---------------------------------------------------------------------------
  // Modulations
  // ---------------------------------------------------------------------------
  c_demap_qpsk :
  cover property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && symbol_kind == KindLlr && modulation == ModQpsk);

  c_demap_8psk :
  cover property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && symbol_kind == KindLlr && modulation == Mod8psk);

  c_demap_16apsk :
  cover property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && symbol_kind == KindLlr && modulation == Mod16apsk);

  c_demap_spare :
  cover property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && symbol_kind == KindLlr && modulation == ModSpare);

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  c_window_w0 :
  cover property (@(posedge clk) disable iff (!rst_n) window_start && window == '0);

  c_window_w8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_start && window == WindowW'(WindowMax));

  c_window_write_in_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_ok && write_addr == RegWindow && window_active != '0);

  c_tail_unread_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) tail_unread);

  c_ring_top_class :
  cover property (@(posedge clk) disable iff (!rst_n) ring_top != '0);

  c_region_two_classes :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(region_lists) >= 2);

  c_sf_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) sf_wrap);

  // ---------------------------------------------------------------------------
  // Window lists and the pool
  // ---------------------------------------------------------------------------
  c_list_three_windows :
  cover property (@(posedge clk) disable iff (!rst_n) list_three != '0);

  c_head_from_pool :
  cover property (@(posedge clk) disable iff (!rst_n) head_refill != '0);

  c_head_cut :
  cover property (@(posedge clk) disable iff (!rst_n) head_cut);

  c_miss_unsearched :
  cover property (@(posedge clk) disable iff (!rst_n) miss_unsearched);

  c_give_back :
  cover property (@(posedge clk) disable iff (!rst_n) give_back != '0);

  c_drop_behind_newest :
  cover property (@(posedge clk) disable iff (!rst_n) drop_behind);

  c_late_drop_released :
  cover property (@(posedge clk) disable iff (!rst_n) released_by_age);

  c_push_held_by_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) push_held != '0);

  c_pool_32_used :
  cover property (@(posedge clk) disable iff (!rst_n) pool_32_used);

  // ---------------------------------------------------------------------------
  // Holds, refusals and drops
  // ---------------------------------------------------------------------------
  c_list_held_far :
  cover property (@(posedge clk) disable iff (!rst_n) list_held_far);

  c_bank_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_fire && write_refused);

  c_burst_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) out_count[CountBurstsDropped]);

  c_llr_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) out_count[CountLlrDropped]);

  c_report_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) out_count[CountReportsDropped]);

  // ---------------------------------------------------------------------------
  // Burst table
  // ---------------------------------------------------------------------------
  c_lookup_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_take && l1_valid);

  c_lookup_held_no_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready);

  c_lookup_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) l3_valid && l3_read && l3_forward);

  c_lookup_bypass_record :
  cover property (@(posedge clk) disable iff (!rst_n) l4_record && l4_forward);

  c_start_repeated :
  cover property (@(posedge clk) disable iff (!rst_n) start_repeated);

  c_pair_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_rewrite && low_entry[TableEntryW-1]);

  c_pair_late_even :
  cover property (@(posedge clk) disable iff (!rst_n) pair_rewrite && even_late && !record_late);

  c_pair_late_odd :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_rewrite && record_late && low_entry[TableEntryW-1]);

  c_mark_word :
  cover property (@(posedge clk) disable iff (!rst_n) mark_write && mark_first);

  c_mark_bit :
  cover property (@(posedge clk) disable iff (!rst_n) mark_write && !mark_first);

  c_mark_word_reused :
  cover property (@(posedge clk) disable iff (!rst_n)
      mark_write && mark_first && bank_reused[l3_bank]);

  c_close_looked :
  cover property (@(posedge clk) disable iff (!rst_n)
      sweep_read && sweep_entry[TableEntryW-1] && sweep_looked);

  c_close_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) close_skipped);

endmodule
