// =============================================================================
// oc_demod_plan_list.sv : burst-list intake, checks and table writes
// =============================================================================

// Takes the lists of s_list (spec 6.2), checks them, and writes every slot of
// an accepted list into its table bank, a pair of slots per word: a record in
// the cycle its beat is taken, with the even record this list has just
// written when the record is for the odd slot of that pair, and the pairs
// without a record empty. A LATE record is written as an empty entry. The
// write reaches the table a cycle later.
//
// tready is low in reset, while a header is held (its superframe 18 or more
// ahead of cur, or no bank free for a new superframe), while the pairs below
// the presented record or after the last record are written empty, one a
// cycle, and while a LATE record waits for the side output.
module oc_demod_plan_list
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Banks  = ListSuperframes,
    localparam int unsigned BankW  = $clog2(Banks),
    localparam int unsigned TotalW = TableAddrW + 1,
    localparam int unsigned PlaceW = SlotW + MaxClass,
    localparam int unsigned EntryW = 1 + TidW + ModcodW,
    localparam int unsigned WordW  = 2 * EntryW,
    localparam int unsigned WordAddrW = TableAddrW - 1
) (
    input logic clk,
    input logic rst_n,

    // List stream. Bits outside the header and record fields are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [        63:0] s_list_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [CarrierW-1:0] s_list_tdest,
    input  logic                s_list_tlast,
    input  logic                s_list_tvalid,
    output logic                s_list_tready,

    // Input superframe
    input logic              cur_valid,
    input logic [SfTagW-1:0] cur_sf,

    // Table banks
    input logic [Banks-1:0]               bank_used,
    input logic [Banks-1:0]               bank_open,
    input logic [Banks-1:0][  SfTagW-1:0] bank_tag,
    input logic [Banks-1:0][  EpochW-1:0] bank_epoch,
    input logic [Banks-1:0][  TotalW-1:0] bank_total,
    input logic [Banks-1:0][CarrierW-1:0] bank_last,
    input logic [Banks-1:0]               bank_mc_valid,
    input logic [Banks-1:0]               bank_mc,

    // MODCOD bank tags (spec 8.1)
    input logic [1:0]             tag_valid,
    input logic [1:0][EpochW-1:0] tag_first,

    // Last window start of the carrier of the list in progress (spec 5.3),
    // its slot in start units of the list's class, as held and as offered
    // by a lookup request of that carrier in the cycle before
    output logic [CarrierW-1:0] list_carrier,
    output logic [  ClassW-1:0] list_class,
    input  logic                lws_valid,
    input  logic [  SfTagW-1:0] lws_sf,
    input  logic [  PlaceW-1:0] lws_start,
    input  logic                offer_valid,
    input  logic [  SfTagW-1:0] offer_sf,
    input  logic [  PlaceW-1:0] offer_start,

    // Header taken: the state to set for the bank and the carrier. ref_take
    // is the header taken into a new bank with a MODCOD bank chosen.
    output logic                  hdr_take,
    output logic                  ref_take,
    output logic                  hdr_new,
    output logic [     BankW-1:0] hdr_bank,
    output logic [       SfW-1:0] hdr_sf,
    output logic [    EpochW-1:0] hdr_epoch,
    output logic                  hdr_mc_valid,
    output logic                  hdr_mc,
    output logic [  CarrierW-1:0] hdr_carrier,
    output logic [    ClassW-1:0] hdr_class,
    output logic [TableAddrW-1:0] hdr_base,

    // Table writes, one word of two slots a cycle
    output logic                 wr_en,
    output logic [    BankW-1:0] wr_bank,
    output logic [WordAddrW-1:0] wr_addr,
    output logic [    WordW-1:0] wr_data,

    // List in progress: its slots from busy_wp up are not written yet
    output logic             busy,
    output logic [BankW-1:0] busy_bank,
    output logic [SlotW-1:0] busy_wp,

    // LATE records, to the side output
    output logic                late_valid,
    input  logic                late_ready,
    output logic [CarrierW-1:0] late_carrier,
    output burst_t              late_burst,

    // Counter events
    output logic ev_list,
    output logic ev_error
);

  // ---------------------------------------------------------------------------
  // Beat fields (spec 6.2)
  // ---------------------------------------------------------------------------
  localparam logic [3:0] KindListHeader = 4'd1;
  localparam logic [3:0] KindListRecord = 4'd2;
  localparam logic [SfTagW-1:0] AheadHold = SfTagW'(ListSuperframes);
  localparam logic [TotalW-1:0] TableEnd = TotalW'(TableSlots);

  // A bank index is below Banks by construction. Reads go through this
  // function so that synthesis is never left an index past the last bank.
  function automatic logic [BankW-1:0] bank_at(input logic [BankW-1:0] index);
    return (index < BankW'(Banks)) ? index : '0;
  endfunction

  logic [       3:0] beat_kind;
  logic [   SfW-1:0] beat_sf;
  logic [EpochW-1:0] beat_epoch;
  logic [ClassW-1:0] beat_class;
  logic [       8:0] beat_records;
  logic [  TidW-1:0] beat_tid;
  logic [StartW-1:0] beat_start;
  logic [ModcodW-1:0] beat_modcod;

  assign beat_kind    = s_list_tdata[63:60];
  assign beat_sf      = s_list_tdata[55:32];
  assign beat_epoch   = s_list_tdata[31:24];
  assign beat_class   = s_list_tdata[18:16];
  assign beat_records = s_list_tdata[8:0];
  assign beat_tid     = s_list_tdata[44:32];
  assign beat_start   = s_list_tdata[24:16];
  assign beat_modcod  = s_list_tdata[11:8];

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle,
    StRecords,
    StDrop,
    StFill
  } state_e;

  state_e                  state;
  logic                    drop_fill;  // the dropped beats belong to a taken list
  logic [       BankW-1:0] in_bank;
  logic [     SfW-1:0]     in_sf;
  logic [  EpochW-1:0]     in_epoch;
  logic                    in_mc;
  logic [CarrierW-1:0]     in_carrier;
  logic [  ClassW-1:0]     in_class;
  logic [   SlotW-1:0]     in_slots;
  logic [   SlotW-1:0]     in_wp;        // first slot not written, always even
  logic [ WordAddrW-1:0]   in_word;      // word of in_wp
  logic [  PlaceW-1:0]     in_wp_start;  // in_wp and the pair after it, in start units
  logic [  PlaceW-1:0]     in_next_start;
  logic [  EntryW-1:0]     in_low_entry; // even entry of the word below in_wp
  logic [         8:0]     in_count;
  logic [         8:0]     in_seen;
  logic                    in_prev_valid;
  logic [  StartW-1:0]     in_prev_start;

  assign list_carrier = in_carrier;
  assign list_class   = in_class;
  assign busy         = (state == StRecords) || (state == StFill)
                     || ((state == StDrop) && drop_fill);
  assign busy_bank    = in_bank;
  assign busy_wp      = in_wp;

  // ---------------------------------------------------------------------------
  // Header checks
  // ---------------------------------------------------------------------------
  logic [ SfTagW-1:0] sf_diff;
  logic               hdr_kind_ok;
  logic               hdr_behind;
  logic               hdr_far;
  logic [  Banks-1:0] hdr_match;
  logic               hdr_found;
  logic [  BankW-1:0] match_bank;
  logic [  BankW-1:0] free_bank;
  logic               any_free;
  logic [  SlotW-1:0] hdr_slots;
  logic [ TotalW-1:0] hdr_total;
  logic [  Banks-1:0] bank_pass;
  logic               hdr_checks_ok;

  assign hdr_kind_ok = (beat_kind == KindListHeader) && (beat_class <= ClassW'(MaxClass));
  assign sf_diff     = beat_sf[SfTagW-1:0] - cur_sf;
  assign hdr_behind  = cur_valid && sf_diff[SfTagW-1];
  assign hdr_far     = cur_valid && !sf_diff[SfTagW-1] && (sf_diff >= AheadHold);
  assign hdr_slots   = class_slots(beat_class);

  always_comb begin
    hdr_match  = '0;
    match_bank = '0;
    free_bank  = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      hdr_match[b] = bank_open[b] && (bank_tag[b] == beat_sf[SfTagW-1:0]);
      if (hdr_match[b]) begin
        match_bank = BankW'(b);
      end
      if (!bank_used[b]) begin
        free_bank = BankW'(b);
      end
    end
  end

  assign hdr_found = |hdr_match;
  assign any_free  = ~&bank_used;

  always_comb begin
    hdr_total = '0;
    for (int b = 0; b < Banks; b++) begin
      if (hdr_match[b]) begin
        hdr_total = hdr_total | bank_total[b];
      end
    end
  end

  // The checks against a bank's lists are made for every bank and picked by
  // the one-hot match, with the fit worked out from the flops for each class
  // ahead of the beat, so that the beat enters late in the decision.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [2**ClassW-1:0] fits;
      for (int k = 0; k < 2 ** ClassW; k++) begin
        fits[k] = (bank_total[b] + TotalW'(class_slots(ClassW'(k)))) <= TableEnd;
      end
      bank_pass[b] = fits[beat_class] && (s_list_tdest > bank_last[b])
                  && (beat_epoch == bank_epoch[b]);
    end
  end

  assign hdr_checks_ok = hdr_found ? |(hdr_match & bank_pass) : (TotalW'(hdr_slots) <= TableEnd);

  // MODCOD bank choice of spec 8.1, from the tags of this cycle
  logic [1:0][EpochW-1:0] tag_dist;
  logic [1:0]             tag_serves;
  logic                   choice_valid;
  logic                   choice;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      tag_dist[b]   = beat_epoch - tag_first[b];
      tag_serves[b] = tag_valid[b] && !tag_dist[b][EpochW-1];
    end
    choice_valid = |tag_serves;
    choice       = tag_serves[1] && (!tag_serves[0] || (tag_dist[1] < tag_dist[0]));
  end

  // ---------------------------------------------------------------------------
  // Record checks
  // ---------------------------------------------------------------------------
  logic [  StartW-1:0] class_mask;
  logic                rec_kind_ok;
  logic                rec_bad;
  logic                rec_late;
  logic                held_late;
  logic                offer_late;
  logic [         8:0] seen_next;
  logic                count_fault;

  // Slots are compared in start units, held in registers, so that the beat's
  // start enters the compares as it is. A start that is not a multiple of
  // 2^class is dropped before either compare counts.
  assign class_mask  = StartW'((1 << in_class) - 1);
  assign rec_kind_ok = (beat_kind == KindListRecord);
  assign rec_bad     = (beat_start >= StartW'(SlotsPerSf)) || ((beat_start & class_mask) != '0)
                    || (in_prev_valid && (beat_start <= in_prev_start));
  assign seen_next   = in_seen + 9'd1;
  assign count_fault = s_list_tlast ? (seen_next != in_count) : (seen_next == in_count);

  // The window of the slot has started when the carrier had a window start
  // at this slot or later of the list's superframe, or in a later superframe.
  function automatic logic started(input logic [SfTagW-1:0] sf, input logic [PlaceW-1:0] start,
                                   input logic [SfTagW-1:0] list_sf,
                                   input logic [StartW-1:0] record_start);
    logic [SfTagW-1:0] distance;
    distance = sf - list_sf;
    return ((distance == '0) && (start >= PlaceW'(record_start)))
        || ((distance != '0) && !distance[SfTagW-1]);
  endfunction

  // An offered request stands for the latest start. Both checks are made
  // beside each other and the offer picks last.
  assign held_late   = lws_valid && started(lws_sf, lws_start, in_sf[SfTagW-1:0], beat_start);
  assign offer_late  = started(offer_sf, offer_start, in_sf[SfTagW-1:0], beat_start);
  assign rec_late    = offer_valid ? offer_late : held_late;

  // ---------------------------------------------------------------------------
  // Beat handling
  // ---------------------------------------------------------------------------
  // A record goes into the word of in_wp, or rewrites the word below it when
  // it is the odd slot of a pair whose even slot this list has just written.
  // That rewrite keeps the even entry from in_low_entry, which is empty
  // unless the last write was a record at that even slot.
  logic              take_beat;   // the presented beat is taken (tready)
  logic              hdr_ok;      // the header passes and is taken into a bank
  logic              rec_store;   // the record is taken at its slot
  logic              rec_write;   // the record's word is written this cycle
  logic              late_push;
  logic [       1:0] errors;
  logic              rec_below;
  logic              rec_odd;
  logic [EntryW-1:0] rec_entry;
  logic              advance;

  assign rec_below = PlaceW'(beat_start) < in_wp_start;
  assign rec_odd   = (beat_start & (StartW'(1) << in_class)) != '0;
  assign rec_entry = rec_late ? '0 : {1'b1, beat_tid, beat_modcod};
  assign rec_write = !(rec_late && late_valid);

  always_comb begin
    take_beat = 1'b0;
    hdr_ok    = 1'b0;
    rec_store = 1'b0;
    late_push = 1'b0;
    errors    = '0;
    wr_en     = 1'b0;
    wr_data   = '0;

    case (state)
      StIdle: begin
        if (s_list_tvalid) begin
          if (!hdr_kind_ok || hdr_behind) begin
            take_beat = 1'b1;
            errors    = 2'd1;
          end else if (hdr_far || (!hdr_found && !any_free)) begin
            take_beat = 1'b0;
          end else if (!hdr_checks_ok) begin
            take_beat = 1'b1;
            errors    = 2'd1;
          end else begin
            take_beat = 1'b1;
            hdr_ok    = 1'b1;
            // A record count that disagrees with TLAST at the header
            if ((beat_records == '0) != s_list_tlast) begin
              errors = 2'd1;
            end
          end
        end
      end

      StRecords: begin
        if (s_list_tvalid) begin
          if (!rec_kind_ok) begin
            take_beat = 1'b1;
            errors    = 2'd1;
          end else if (rec_bad) begin
            take_beat = 1'b1;
            errors    = 2'(1) + 2'(count_fault);
          end else if (PlaceW'(beat_start) >= in_next_start) begin
            // Pairs below the record's pair are written empty first.
            wr_en = 1'b1;
          end else begin
            wr_en = rec_write;
            if (rec_odd) begin
              wr_data = {rec_entry, rec_below ? in_low_entry : EntryW'(0)};
            end else begin
              wr_data = {EntryW'(0), rec_entry};
            end
            if (rec_write) begin
              take_beat = 1'b1;
              rec_store = 1'b1;
              late_push = rec_late;
              errors    = 2'(count_fault);
            end
          end
        end
      end

      StDrop: begin
        take_beat = 1'b1;
      end

      StFill: begin
        wr_en = 1'b1;
      end

      default: ;
    endcase
  end

  logic [SlotW-1:0] wp_next;
  logic [SlotW-1:0] wp_after;

  assign advance       = wr_en && !(rec_store && rec_below);
  assign wp_next       = in_wp + SlotW'(2);
  assign wp_after      = advance ? wp_next : in_wp;
  assign s_list_tready = rst_n && take_beat;
  assign wr_bank       = in_bank;
  assign wr_addr       = (rec_store && rec_below) ? in_word - 1'b1 : in_word;

  // Header outputs: the taken list's bank and carrier state
  assign hdr_take      = rst_n && s_list_tvalid && hdr_ok;
  assign ref_take      = rst_n && s_list_tvalid && (state == StIdle) && hdr_kind_ok && !hdr_behind
                      && !hdr_far && !hdr_found && any_free && (TotalW'(hdr_slots) <= TableEnd)
                      && choice_valid;
  assign hdr_new       = !hdr_found;
  assign hdr_bank      = hdr_found ? match_bank : free_bank;
  assign hdr_sf        = beat_sf;
  assign hdr_epoch     = beat_epoch;
  assign hdr_mc_valid  = hdr_found ? bank_mc_valid[bank_at(match_bank)] : choice_valid;
  assign hdr_mc        = hdr_found ? bank_mc[bank_at(match_bank)] : (choice_valid && choice);
  assign hdr_carrier   = s_list_tdest;
  assign hdr_class     = beat_class;
  assign hdr_base      = TableAddrW'(hdr_total);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= StIdle;
      drop_fill     <= 1'b0;
      in_bank       <= '0;
      in_sf         <= '0;
      in_epoch      <= '0;
      in_mc         <= 1'b0;
      in_carrier    <= '0;
      in_class      <= '0;
      in_slots      <= '0;
      in_wp         <= '0;
      in_word       <= '0;
      in_wp_start   <= '0;
      in_next_start <= '0;
      in_low_entry  <= '0;
      in_count      <= '0;
      in_seen       <= '0;
      in_prev_valid <= 1'b0;
      in_prev_start <= '0;
    end else begin
      if (advance) begin
        in_wp         <= wp_next;
        in_word       <= in_word + 1'b1;
        in_wp_start   <= in_next_start;
        in_next_start <= in_next_start + (PlaceW'(2) << in_class);
      end
      if (wr_en) begin
        in_low_entry <= (rec_store && !rec_odd) ? rec_entry : '0;
      end

      case (state)
        StIdle: begin
          if (s_list_tvalid && take_beat) begin
            if (hdr_ok) begin
              in_bank       <= hdr_bank;
              in_sf         <= beat_sf;
              in_epoch      <= beat_epoch;
              in_mc         <= hdr_mc;
              in_carrier    <= s_list_tdest;
              in_class      <= beat_class;
              in_slots      <= hdr_slots;
              in_wp         <= '0;
              in_word       <= hdr_base[TableAddrW-1:1];
              in_wp_start   <= '0;
              in_next_start <= PlaceW'(2) << beat_class;
              in_low_entry  <= '0;
              in_count      <= beat_records;
              in_seen       <= '0;
              in_prev_valid <= 1'b0;
              drop_fill     <= 1'b1;
              if (s_list_tlast) begin
                state <= StFill;  // every class has 10 slots at least
              end else if (beat_records == '0) begin
                state <= StDrop;
              end else begin
                state <= StRecords;
              end
            end else begin
              drop_fill <= 1'b0;
              if (!s_list_tlast) begin
                state <= StDrop;
              end
            end
          end
        end

        StRecords: begin
          if (s_list_tvalid && take_beat) begin
            if (rec_kind_ok) begin
              in_seen <= seen_next;
            end
            if (rec_store) begin
              in_prev_valid <= 1'b1;
              in_prev_start <= beat_start;
            end
            if (s_list_tlast) begin
              // No fill cycle when the last pair is already written
              state <= (wp_after == in_slots) ? StIdle : StFill;
            end else if (!rec_kind_ok || (seen_next == in_count)) begin
              state <= StDrop;
            end
          end
        end

        StDrop: begin
          if (s_list_tvalid && s_list_tlast) begin
            state <= (drop_fill && (in_wp != in_slots)) ? StFill : StIdle;
          end
        end

        StFill: begin
          if (wp_next == in_slots) begin
            state <= StIdle;
          end
        end

        default: state <= StIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // LATE records
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid   <= 1'b0;
      late_carrier <= '0;
      late_burst   <= '0;
    end else if (late_push) begin
      late_valid   <= 1'b1;
      late_carrier <= in_carrier;
      late_burst   <= '{
          tid: beat_tid,
          sf: in_sf,
          start: beat_start,
          modcod: beat_modcod,
          epoch: in_epoch,
          class_id: in_class,
          bank: in_mc,
          status: StatusLate
      };
    end else if (late_ready) begin
      late_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  // A record can fail its own check and end its list's count in one beat;
  // the second error is counted a cycle later.
  logic [1:0] error_pending;
  logic [2:0] error_total;

  assign error_total = 3'(error_pending) + 3'(errors);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_pending <= '0;
      ev_error      <= 1'b0;
      ev_list       <= 1'b0;
    end else begin
      ev_error      <= (error_total != '0);
      error_pending <= 2'((error_total != '0) ? error_total - 3'd1 : 3'd0);
      ev_list       <= hdr_take;
    end
  end

endmodule
