// =============================================================================
// oc_demod_plan.sv : burst table, list intake, lookups and bank close
// =============================================================================

// The burst table (spec 5) holds Banks superframe banks, each a two-port
// array of 2,048 words that hold the entries {valid, tid, modcod} of an even
// slot and the odd slot after it. A bank is taken from the free pool by the
// first list of a superframe and tagged with its superframe; it is closed
// when the input superframe cur moves ahead of it, swept for the records
// never looked up, and freed.
//
// Only the list writer writes the table. Lookups, one a cycle, read open
// banks and the close sweep reads closing ones. A lookup does not clear what
// it reads: it sets the slot's bit in the bank's looked-up marks, and the
// sweep sends only records whose mark is clear. Per bank the flops hold the
// superframe, the epoch, the chosen MODCOD bank, the slots taken, the last
// carrier and a valid bit per marks word; per bank and carrier the list's
// presence, class, base and first slot not looked up.
module oc_demod_plan
  import oc_demod_pkg::*;
#(
    parameter int unsigned Banks = ListSuperframes
) (
    input logic clk,
    input logic rst_n,

    // List stream (spec 6.2)
    input  logic [        63:0] s_list_tdata,
    input  logic [CarrierW-1:0] s_list_tdest,
    input  logic                s_list_tlast,
    input  logic                s_list_tvalid,
    output logic                s_list_tready,

    oc_demod_cfg_if.unit     settings,
    oc_demod_lookup_if.plan  lookup,
    oc_demod_side_if.source  side,
    oc_demod_ref_if.source   refs,
    oc_demod_event_if.source events
);

  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned PlaceW = SlotW + MaxClass;
  localparam int unsigned TotalW = TableAddrW + 1;
  localparam int unsigned EntryW = 1 + TidW + ModcodW;
  localparam int unsigned WordW = 2 * EntryW;
  localparam int unsigned WordAddrW = TableAddrW - 1;
  localparam int unsigned MarkW = 64;
  localparam int unsigned MarkBitW = $clog2(MarkW);
  localparam int unsigned MarkWords = TableSlots / MarkW;
  localparam int unsigned MarkAddrW = TableAddrW - MarkBitW;
  localparam int unsigned SideW = CarrierW + $bits(burst_t);

  // Lookups between the take and the NO_EPOCH push. The queue holds at least
  // those, the burst it is sending and one more, so lookups at one a cycle
  // never wait while the side output takes a burst a cycle.
  localparam int unsigned LookupStages = 4;
  localparam int unsigned NoEpochDepth = 2 ** $clog2(LookupStages + 2);
  localparam int unsigned NoEpochCountW = $clog2(NoEpochDepth + 1);

  // A bank index is below Banks by construction. Reads go through this
  // function so that synthesis is never left an index past the last bank.
  function automatic logic [BankW-1:0] bank_at(input logic [BankW-1:0] index);
    return (index < BankW'(Banks)) ? index : '0;
  endfunction

  function automatic logic sf_ahead(input logic [SfTagW-1:0] a, input logic [SfTagW-1:0] b);
    logic [SfTagW-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[SfTagW-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Bank and list state
  // ---------------------------------------------------------------------------
  logic [Banks-1:0]                                 bank_used;
  logic [Banks-1:0]                                 bank_closing;
  logic [Banks-1:0]                                 bank_open;
  logic [Banks-1:0][       SfW-1:0]                 bank_sf;
  logic [Banks-1:0][    SfTagW-1:0]                 bank_tag;
  logic [Banks-1:0][    EpochW-1:0]                 bank_epoch;
  logic [Banks-1:0]                                 bank_mc_valid;
  logic [Banks-1:0]                                 bank_mc;
  logic [Banks-1:0][    TotalW-1:0]                 bank_total;
  logic [Banks-1:0][  CarrierW-1:0]                 bank_last;
  logic [Banks-1:0][  Carriers-1:0]                 list_present;
  logic [Banks-1:0][  Carriers-1:0][    ClassW-1:0] list_class;
  logic [Banks-1:0][  Carriers-1:0][TableAddrW-1:0] list_base;
  logic [Banks-1:0][  Carriers-1:0][     SlotW-1:0] list_next;
  logic [Banks-1:0][ MarkWords-1:0]                 marks_valid;

  assign bank_open = bank_used & ~bank_closing;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_tag[b] = bank_sf[b][SfTagW-1:0];
    end
  end

  // Per carrier, the last window start looked up (spec 5.3), that of the
  // carrier of the list in progress, and the request offered a cycle ago
  logic [Carriers-1:0]                lws_valid;
  logic [Carriers-1:0][  SfTagW-1:0]  lws_sf;
  logic [Carriers-1:0][   SlotW-1:0]  lws_slot;
  logic                               list_lws_valid;
  logic               [  SfTagW-1:0]  list_lws_sf;
  logic               [  PlaceW-1:0]  list_lws_start;
  logic                               offer_valid;
  logic               [  SfTagW-1:0]  offer_sf;
  logic               [CarrierW-1:0]  offer_carrier;
  logic               [   SlotW-1:0]  offer_slot;
  logic                               offer_here;
  logic               [  PlaceW-1:0]  offer_start;

  // ---------------------------------------------------------------------------
  // List intake
  // ---------------------------------------------------------------------------
  logic [  CarrierW-1:0] list_carrier;
  logic [    ClassW-1:0] list_busy_class;
  logic                  hdr_take;
  logic                  ref_take;
  logic                  hdr_new;
  logic [     BankW-1:0] hdr_bank;
  logic [       SfW-1:0] hdr_sf;
  logic [    EpochW-1:0] hdr_epoch;
  logic                  hdr_mc_valid;
  logic                  hdr_mc;
  logic [  CarrierW-1:0] hdr_carrier;
  logic [    ClassW-1:0] hdr_class;
  logic [TableAddrW-1:0] hdr_base;
  logic                  wr_en;
  logic [     BankW-1:0] wr_bank;
  logic [ WordAddrW-1:0] wr_addr;
  logic [     WordW-1:0] wr_data;
  logic                  table_we;
  logic [     BankW-1:0] table_bank;
  logic [ WordAddrW-1:0] table_waddr;
  logic [     WordW-1:0] table_wdata;
  logic                  list_busy;
  logic [     BankW-1:0] list_busy_bank;
  logic [     SlotW-1:0] list_busy_wp;
  logic                  late_valid;
  logic                  late_ready;
  logic [  CarrierW-1:0] late_carrier;
  burst_t                late_burst;
  logic                  ev_list;
  logic                  ev_error;
  logic [1:0][EpochW-1:0] tag_first;

  assign tag_first = {settings.bank_first[1], settings.bank_first[0]};

  oc_demod_plan_list #(
      .Banks(Banks)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_list_tdata (s_list_tdata),
      .s_list_tdest (s_list_tdest),
      .s_list_tlast (s_list_tlast),
      .s_list_tvalid(s_list_tvalid),
      .s_list_tready(s_list_tready),
      .cur_valid    (lookup.cur_valid),
      .cur_sf       (lookup.cur_sf),
      .bank_used    (bank_used),
      .bank_open    (bank_open),
      .bank_tag     (bank_tag),
      .bank_epoch   (bank_epoch),
      .bank_total   (bank_total),
      .bank_last    (bank_last),
      .bank_mc_valid(bank_mc_valid),
      .bank_mc      (bank_mc),
      .tag_valid    (settings.bank_valid),
      .tag_first    (tag_first),
      .list_carrier (list_carrier),
      .list_class   (list_busy_class),
      .lws_valid    (list_lws_valid),
      .lws_sf       (list_lws_sf),
      .lws_start    (list_lws_start),
      .offer_valid  (offer_here),
      .offer_sf     (offer_sf),
      .offer_start  (offer_start),
      .hdr_take     (hdr_take),
      .ref_take     (ref_take),
      .hdr_new      (hdr_new),
      .hdr_bank     (hdr_bank),
      .hdr_sf       (hdr_sf),
      .hdr_epoch    (hdr_epoch),
      .hdr_mc_valid (hdr_mc_valid),
      .hdr_mc       (hdr_mc),
      .hdr_carrier  (hdr_carrier),
      .hdr_class    (hdr_class),
      .hdr_base     (hdr_base),
      .wr_en        (wr_en),
      .wr_bank      (wr_bank),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .busy         (list_busy),
      .busy_bank    (list_busy_bank),
      .busy_wp      (list_busy_wp),
      .late_valid   (late_valid),
      .late_ready   (late_ready),
      .late_carrier (late_carrier),
      .late_burst   (late_burst),
      .ev_list      (ev_list),
      .ev_error     (ev_error)
  );

  // ---------------------------------------------------------------------------
  // Header registers
  // ---------------------------------------------------------------------------
  // The per-carrier list state and the bank's totals are written a cycle
  // after the header is taken, to keep the list port out of their decode.
  // Their next reader is the list answer for a sample beat, which takes the
  // header from these registers in that cycle. The next header is checked ten
  // cycles later at the earliest, and lookups of the list come later still.
  logic                  set_valid;
  logic [     BankW-1:0] set_bank;
  logic [    SfTagW-1:0] set_tag;
  logic [  CarrierW-1:0] set_carrier;
  logic [    ClassW-1:0] set_class;
  logic [TableAddrW-1:0] set_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_valid <= 1'b0;
    end else begin
      set_valid <= hdr_take;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_take) begin
      set_bank    <= hdr_bank;
      set_tag     <= hdr_sf[SfTagW-1:0];
      set_carrier <= hdr_carrier;
      set_class   <= hdr_class;
      set_base    <= hdr_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Close sweep
  // ---------------------------------------------------------------------------
  logic [     Banks-1:0] bank_blocked;
  logic [     BankW-1:0] sweep_bank;
  logic [  CarrierW-1:0] sweep_read_carrier;
  logic                  sw_req;
  // The slot parity of the sweep's address is taken inside the close unit.
  // verilator lint_off UNUSEDSIGNAL
  logic [TableAddrW-1:0] sw_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic                  sweep_valid;
  logic                  sweep_ready;
  logic [  CarrierW-1:0] sweep_side_carrier;
  burst_t                sweep_side_burst;
  logic                  free_valid;
  logic [     BankW-1:0] free_bank;
  logic                  free_mc_valid;
  logic                  free_mc;
  logic [TableAddrW-1:0] sweep_data_addr;
  logic [Banks-1:0][ WordW-1:0] bank_rdata;
  logic [Banks-1:0][ MarkW-1:0] marks_rdata;
  logic [Banks-1:0][EntryW-1:0] sweep_entry;
  logic [Banks-1:0]             sweep_looked;
  logic [Banks-1:0][EntryW-1:0] lookup_entry;

  oc_demod_plan_close #(
      .Banks(Banks)
  ) u_close (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_closing (bank_used & bank_closing),
      .bank_blocked (bank_blocked),
      .sweep_bank   (sweep_bank),
      .read_carrier (sweep_read_carrier),
      .bank_present (list_present[bank_at(sweep_bank)]),
      .car_class    (list_class[bank_at(sweep_bank)][sweep_read_carrier]),
      .car_base     (list_base[bank_at(sweep_bank)][sweep_read_carrier]),
      .car_next     (list_next[bank_at(sweep_bank)][sweep_read_carrier]),
      .bank_sf      (bank_sf[bank_at(sweep_bank)]),
      .bank_epoch   (bank_epoch[bank_at(sweep_bank)]),
      .bank_mc_valid(bank_mc_valid[bank_at(sweep_bank)]),
      .bank_mc      (bank_mc[bank_at(sweep_bank)]),
      .rd_req       (sw_req),
      .rd_addr      (sw_addr),
      .data_addr    (sweep_data_addr),
      .rd_entry     (sweep_entry[bank_at(sweep_bank)]),
      .rd_looked    (sweep_looked[bank_at(sweep_bank)]),
      .out_valid    (sweep_valid),
      .out_ready    (sweep_ready),
      .out_carrier  (sweep_side_carrier),
      .out_burst    (sweep_side_burst),
      .free_valid   (free_valid),
      .free_bank    (free_bank),
      .free_mc_valid(free_mc_valid),
      .free_mc      (free_mc)
  );

  // ---------------------------------------------------------------------------
  // Info answers: present and class of a carrier's list, one cycle later
  // ---------------------------------------------------------------------------
  // Each bank's entry for the carrier is read beside the superframe match,
  // and the matching bank is picked one-hot.
  logic              info_fresh;
  logic              info_hit;
  logic [ClassW-1:0] info_class;

  // A header taken in the cycle before is not in the bank state yet
  assign info_fresh = set_valid && (set_tag == lookup.info_sf)
                   && (set_carrier == lookup.info_carrier);

  always_comb begin
    info_hit   = info_fresh;
    info_class = info_fresh ? set_class : '0;
    for (int b = 0; b < Banks; b++) begin
      if (bank_open[b] && (bank_tag[b] == lookup.info_sf)
          && list_present[b][lookup.info_carrier]) begin
        info_hit   = 1'b1;
        info_class = info_class | list_class[b][lookup.info_carrier];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup.info_present <= 1'b0;
      lookup.info_class   <= '0;
    end else begin
      lookup.info_present <= lookup.info_valid && info_hit;
      lookup.info_class   <= lookup.info_valid ? info_class : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot lookups
  // ---------------------------------------------------------------------------
  // A request taken in cycle t finds its bank at t + 1, reads the carrier's
  // list state at t + 2, reads the table word and writes the slot's mark at
  // t + 3, takes the entry at t + 4 and is answered at t + 5.
  logic                    req_take;

  logic                    l1_valid;
  logic [    SfTagW-1:0]   l1_sf;
  logic [  CarrierW-1:0]   l1_carrier;
  logic [     SlotW-1:0]   l1_slot;
  logic                    l1_prev_valid;
  logic [    SfTagW-1:0]   l1_prev_sf;
  logic [     SlotW-1:0]   l1_prev_slot;
  logic [    SfTagW-1:0]   l1_prev_diff;
  logic                    l1_after;
  logic                    l1_found;
  logic [     BankW-1:0]   l1_bank;
  logic [     Banks-1:0]   l1_match;

  logic                    l2_valid;
  logic                    l2_after;
  logic                    l2_found;
  logic [     BankW-1:0]   l2_bank;
  logic [     Banks-1:0]   l2_match;
  logic [  CarrierW-1:0]   l2_carrier;
  logic [     SlotW-1:0]   l2_slot;
  logic                    l2_present;
  logic [    ClassW-1:0]   l2_class;
  logic [TableAddrW-1:0]   l2_base;
  logic [     SlotW-1:0]   l2_next;
  logic                    l2_unwritten;
  logic                    l2_lookup;

  logic                    l3_valid;
  logic                    l3_mark;
  logic                    l3_read;
  logic [     BankW-1:0]   l3_bank;
  logic [TableAddrW-1:0]   l3_addr;
  logic [  CarrierW-1:0]   l3_carrier;
  logic [    ClassW-1:0]   l3_class;
  logic [     SlotW-1:0]   l3_slot;
  logic                    l3_forward;
  logic [     MarkW-1:0]   l3_bit;

  logic                    l4_valid;
  logic                    l4_read;
  logic [     BankW-1:0]   l4_bank;
  logic                    l4_odd;
  logic [  CarrierW-1:0]   l4_carrier;
  logic [    ClassW-1:0]   l4_class;
  logic [     SlotW-1:0]   l4_slot;
  logic                    l4_forward;
  logic [     WordW-1:0]   l4_written;
  logic [    EntryW-1:0]   l4_entry;
  logic                    l4_record;
  logic                    l4_mc_valid;
  burst_t                  l4_burst;

  logic [NoEpochCountW-1:0] ne_count;
  logic                    ne_room;

  assign ne_room = (ne_count + NoEpochCountW'(l1_valid) + NoEpochCountW'(l2_valid)
                   + NoEpochCountW'(l3_valid) + NoEpochCountW'(l4_valid))
                   < NoEpochCountW'(NoEpochDepth);
  assign lookup.req_ready = rst_n && ne_room;
  assign req_take = lookup.req_valid && lookup.req_ready;

  // Stage 1: the open bank of the superframe, and whether the slot comes
  // after the carrier's last window start looked up. A start at that slot
  // again, or behind it, finds no record: every record it could find was
  // found by the earlier start or is LATE.
  assign l1_prev_diff = l1_sf - l1_prev_sf;
  assign l1_after     = !l1_prev_valid
                     || ((l1_prev_diff == '0) ? (l1_slot > l1_prev_slot)
                                              : !l1_prev_diff[SfTagW-1]);

  always_comb begin
    l1_found = 1'b0;
    l1_bank  = '0;
    for (int b = 0; b < Banks; b++) begin
      l1_match[b] = bank_open[b] && (bank_tag[b] == l1_sf);
      if (l1_match[b]) begin
        l1_found = 1'b1;
        l1_bank  = BankW'(b);
      end
    end
  end

  // Stage 2: the carrier's list, read in every bank and picked by the
  // one-hot match. A slot at or above the write pointer of the list being
  // taken is not written yet: a record taken for it from now on is LATE.
  always_comb begin
    l2_present = 1'b0;
    l2_class   = '0;
    l2_base    = '0;
    l2_next    = '0;
    for (int b = 0; b < Banks; b++) begin
      if (l2_match[b]) begin
        l2_present = l2_present | list_present[b][l2_carrier];
        l2_class   = l2_class | list_class[b][l2_carrier];
        l2_base    = l2_base | list_base[b][l2_carrier];
        l2_next    = l2_next | list_next[b][l2_carrier];
      end
    end
  end

  assign l2_unwritten = list_busy && (list_busy_bank == l2_bank) && (list_carrier == l2_carrier)
                     && (l2_slot >= list_busy_wp);
  assign l2_lookup    = l2_valid && l2_after && l2_found && l2_present
                     && (l2_slot < class_slots(l2_class));

  // Stage 3: a table write of the word read in the same cycle is taken from
  // the write port, so the macro's answer to a collision is never used.
  assign l3_forward = table_we && (table_bank == l3_bank)
                   && (table_waddr == l3_addr[TableAddrW-1:1]);
  assign l3_bit     = MarkW'(1) << l3_addr[MarkBitW-1:0];

  // Stage 4: the entry
  assign l4_entry    = !l4_forward ? lookup_entry[bank_at(l4_bank)]
                     : l4_odd ? l4_written[WordW-1-:EntryW] : l4_written[EntryW-1:0];
  assign l4_record   = l4_valid && l4_read && l4_entry[EntryW-1];
  assign l4_mc_valid = bank_mc_valid[bank_at(l4_bank)];
  assign l4_burst    = '{
          tid: l4_entry[EntryW-2-:TidW],
          sf: bank_sf[bank_at(l4_bank)],
          start: StartW'(l4_slot << l4_class),
          modcod: l4_entry[ModcodW-1:0],
          epoch: bank_epoch[bank_at(l4_bank)],
          class_id: l4_class,
          bank: bank_mc[bank_at(l4_bank)],
          status: l4_mc_valid ? StatusOk : StatusNoEpoch
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
      l3_valid <= 1'b0;
      l4_valid <= 1'b0;
      l3_mark  <= 1'b0;
      lookup.rsp_valid <= 1'b0;
      lookup.rsp_hit   <= 1'b0;
    end else begin
      l1_valid <= req_take;
      l2_valid <= l1_valid;
      l3_valid <= l2_valid;
      l4_valid <= l3_valid;
      l3_mark  <= l2_lookup;
      lookup.rsp_valid <= l4_valid;
      lookup.rsp_hit   <= l4_record && l4_mc_valid;
    end
  end

  // The carrier's last start is read as the request is taken, before the
  // request replaces it.
  always_ff @(posedge clk) begin
    if (req_take) begin
      l1_sf         <= lookup.req_sf;
      l1_carrier    <= lookup.req_carrier;
      l1_slot       <= lookup.req_slot;
      l1_prev_valid <= lws_valid[lookup.req_carrier];
      l1_prev_sf    <= lws_sf[lookup.req_carrier];
      l1_prev_slot  <= lws_slot[lookup.req_carrier];
    end
    l2_after    <= l1_after;
    l2_found    <= l1_found;
    l2_bank     <= l1_bank;
    l2_match    <= l1_match;
    l2_carrier  <= l1_carrier;
    l2_slot     <= l1_slot;
    l3_read     <= l2_lookup && !l2_unwritten;
    l3_bank     <= l2_bank;
    l3_addr     <= l2_base + TableAddrW'(l2_slot);
    l3_carrier  <= l2_carrier;
    l3_class    <= l2_class;
    l3_slot     <= l2_slot;
    l4_read     <= l3_read;
    l4_bank     <= l3_bank;
    l4_odd      <= l3_addr[0];
    l4_carrier  <= l3_carrier;
    l4_class    <= l3_class;
    l4_slot     <= l3_slot;
    l4_forward  <= l3_forward;
    l4_written  <= table_wdata;
    // The burst is 0 without a record; a NO_EPOCH record shows its status.
    lookup.rsp_burst <= l4_record ? l4_burst : '0;
  end

  // ---------------------------------------------------------------------------
  // Last window starts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lws_valid <= '0;
    end else if (req_take) begin
      lws_valid[lookup.req_carrier] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      lws_sf[lookup.req_carrier]   <= lookup.req_sf;
      lws_slot[lookup.req_carrier] <= lookup.req_slot;
    end
  end

  // The record check of the list in progress reads its carrier's last start
  // from registers and counts the request that was on offer in the cycle
  // before, so that no path runs from the lookup queue to tready. Between
  // them they hold every start from the cycle after its request is first
  // offered, and a record taken in that first cycle is still written before
  // the lookup reads. The slot is kept in start units of the list's class.
  // The state of both the carrier in progress and that of a header on the
  // port is worked out, and the header picks last.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_lws_valid <= 1'b0;
      offer_valid    <= 1'b0;
    end else begin
      list_lws_valid <= hdr_take ? lws_valid[hdr_carrier] : lws_valid[list_carrier];
      offer_valid    <= lookup.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    list_lws_sf    <= hdr_take ? lws_sf[hdr_carrier] : lws_sf[list_carrier];
    list_lws_start <= hdr_take ? PlaceW'(lws_slot[hdr_carrier]) << hdr_class
                               : PlaceW'(lws_slot[list_carrier]) << list_busy_class;
    offer_sf       <= lookup.req_sf;
    offer_carrier  <= lookup.req_carrier;
    offer_slot     <= lookup.req_slot;
  end

  // The requests of one carrier come in slot order, so the one on offer is
  // its latest.
  assign offer_here  = offer_valid && (offer_carrier == list_carrier);
  assign offer_start = PlaceW'(offer_slot) << list_busy_class;

  // ---------------------------------------------------------------------------
  // NO_EPOCH bursts
  // ---------------------------------------------------------------------------
  // The record leaves as a side burst and the lookup answers no hit.
  logic             ne_valid;
  logic             ne_ready;
  logic [SideW-1:0] ne_data;
  logic             ne_push;

  assign ne_push = l4_record && !l4_mc_valid;

  // in_ready is always high by the credit of req_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  oc_fifo #(
      .Width(SideW),
      .Depth(NoEpochDepth)
  ) u_no_epoch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ne_push),
      .in_ready (),
      .in_data  ({l4_carrier, l4_burst}),
      .out_valid(ne_valid),
      .out_ready(ne_ready),
      .out_data (ne_data),
      .count    (ne_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Table banks
  // ---------------------------------------------------------------------------
  // Each word holds the entries of an even slot and the odd slot after it.
  // Lists alone write the table. Lookups read open banks and the sweep reads
  // closing ones, never both in one bank and cycle.
  //
  // A list write reaches the table a cycle after its beat is taken, since the
  // LATE test that decides it waits for the lookup on offer. A lookup taken
  // after the beat reads its word three cycles later at the earliest.
  logic [    Banks-1:0] port_lookup_rd;
  logic [    Banks-1:0] port_sweep_rd;
  logic [    Banks-1:0] port_list_wr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_we <= 1'b0;
    end else begin
      table_we <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      table_bank  <= wr_bank;
      table_waddr <= wr_addr;
      table_wdata <= wr_data;
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      port_lookup_rd[b] = l3_valid && l3_read && (l3_bank == BankW'(b));
      port_sweep_rd[b]  = sw_req && (sweep_bank == BankW'(b));
      port_list_wr[b]   = table_we && (table_bank == BankW'(b));
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                 read;
    logic [WordAddrW-1:0] read_addr;

    assign read      = rst_n && (port_lookup_rd[b] || port_sweep_rd[b]);
    assign read_addr = port_lookup_rd[b] ? l3_addr[TableAddrW-1:1] : sw_addr[TableAddrW-1:1];

    oc_ram_1r1w #(
        .Depth(TableSlots / 2),
        .Width(WordW)
    ) u_table (
        .clk  (clk),
        .re   (read),
        .raddr(read_addr),
        .rdata(bank_rdata[b]),
        .we   (port_list_wr[b]),
        .waddr(table_waddr),
        .wdata(table_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Looked-up marks
  // ---------------------------------------------------------------------------
  // One bit per slot. A marks word reads as zero until its valid bit is set,
  // so no array is cleared: the first mark of a word since the bank was
  // freed writes the whole word, every later one its own bit.
  logic [Banks-1:0] mark_write;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      mark_write[b] = l3_valid && l3_mark && (l3_bank == BankW'(b));
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_marks
    logic             first;
    logic [MarkW-1:0] mask;

    assign first = !marks_valid[b][l3_addr[TableAddrW-1-:MarkAddrW]];
    assign mask  = first ? '1 : l3_bit;

    oc_ram_1r1w_mask #(
        .Depth(MarkWords),
        .Width(MarkW)
    ) u_marks (
        .clk  (clk),
        .re   (rst_n && port_sweep_rd[b]),
        .raddr(sw_addr[TableAddrW-1-:MarkAddrW]),
        .rdata(marks_rdata[b]),
        .we   (rst_n && mark_write[b]),
        .waddr(l3_addr[TableAddrW-1-:MarkAddrW]),
        .wdata(l3_bit),
        .wmask(mask)
    );
  end

  // Each bank's read data is cut to the slot's entry, and its mark to the
  // slot's bit, before the pick among banks.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      lookup_entry[b] = l4_odd ? bank_rdata[b][WordW-1-:EntryW] : bank_rdata[b][EntryW-1:0];
      sweep_entry[b]  = sweep_data_addr[0] ? bank_rdata[b][WordW-1-:EntryW]
                                           : bank_rdata[b][EntryW-1:0];
      sweep_looked[b] = marks_valid[b][sweep_data_addr[TableAddrW-1-:MarkAddrW]]
                     && marks_rdata[b][sweep_data_addr[MarkBitW-1:0]];
    end
  end

  // A bank may not be swept while a list is written into it or a lookup of it
  // is still in flight.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_blocked[b] = (list_busy && (list_busy_bank == BankW'(b)))
                     || (l2_valid && l2_found && (l2_bank == BankW'(b)))
                     || (l3_valid && (l3_bank == BankW'(b)))
                     || (l4_valid && (l4_bank == BankW'(b)));
    end
  end

  // ---------------------------------------------------------------------------
  // Bank and list state updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_used    <= '0;
      bank_closing <= '0;
      list_present <= '0;
      marks_valid  <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        // Close when cur moves ahead of the bank's superframe (spec 5.2)
        if (bank_used[b] && lookup.cur_valid && sf_ahead(lookup.cur_sf, bank_tag[b])) begin
          bank_closing[b] <= 1'b1;
        end
        if (mark_write[b]) begin
          marks_valid[b][l3_addr[TableAddrW-1-:MarkAddrW]] <= 1'b1;
        end
      end
      if (hdr_take) begin
        bank_used[hdr_bank] <= 1'b1;
      end
      if (set_valid) begin
        list_present[set_bank][set_carrier] <= 1'b1;
      end
      if (free_valid) begin
        bank_used[free_bank]    <= 1'b0;
        bank_closing[free_bank] <= 1'b0;
        list_present[free_bank] <= '0;
        marks_valid[free_bank]  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_take && hdr_new) begin
      bank_sf[hdr_bank]       <= hdr_sf;
      bank_epoch[hdr_bank]    <= hdr_epoch;
      bank_mc_valid[hdr_bank] <= hdr_mc_valid;
      bank_mc[hdr_bank]       <= hdr_mc;
    end
    if (set_valid) begin
      bank_total[set_bank]              <= TotalW'(set_base) + TotalW'(class_slots(set_class));
      bank_last[set_bank]               <= set_carrier;
      list_class[set_bank][set_carrier] <= set_class;
      list_base[set_bank][set_carrier]  <= set_base;
      list_next[set_bank][set_carrier]  <= '0;
    end
    // The first slot not looked up moves on while lookups come slot after slot.
    if (l2_lookup && (l2_slot == l2_next)) begin
      list_next[l2_bank][l2_carrier] <= l2_slot + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Side output: NO_EPOCH first, then LATE, then GAP of the close
  // ---------------------------------------------------------------------------
  logic load_side;

  assign load_side   = !side.valid || side.ready;
  assign ne_ready    = load_side;
  assign late_ready  = load_side && !ne_valid;
  assign sweep_ready = load_side && !ne_valid && !late_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side.valid <= 1'b0;
    end else if (load_side) begin
      side.valid <= ne_valid || late_valid || sweep_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_side) begin
      if (ne_valid) begin
        {side.carrier, side.burst} <= ne_data;
      end else if (late_valid) begin
        side.carrier <= late_carrier;
        side.burst   <= late_burst;
      end else begin
        side.carrier <= sweep_side_carrier;
        side.burst   <= sweep_side_burst;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // References and counter events
  // ---------------------------------------------------------------------------
  // The take is in the cycle of the choice, so that a write to the chosen
  // bank in that cycle is refused.
  assign refs.take      = ref_take;
  assign refs.take_bank = hdr_mc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refs.release_ref  <= 1'b0;
      refs.release_bank <= 1'b0;
    end else begin
      refs.release_ref  <= free_valid && free_mc_valid;
      refs.release_bank <= free_mc;
    end
  end

  always_comb begin
    events.count                  = '0;
    events.count[CountLists]      = ev_list;
    events.count[CountListErrors] = ev_error;
  end

endmodule
