// =============================================================================
// oc_demod_plan_checker.sv : burst plan assertions
// =============================================================================

// Bound into oc_demod_plan (dv/demod/checkers/oc_demod_binds_a.sv). The table
// and the looked-up marks are modelled here from the list writes and the
// lookups, and every word read and every GAP decision of the sweep is held
// against the model.
module oc_demod_plan_checker
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Banks        = ListSuperframes,
    parameter  int unsigned NoEpochDepth = 6,
    localparam int unsigned BankW        = $clog2(Banks),
    localparam int unsigned EntryW       = 1 + TidW + ModcodW,
    localparam int unsigned WordW        = 2 * EntryW,
    localparam int unsigned WordAddrW    = TableAddrW - 1,
    localparam int unsigned NoEpochCountW = $clog2(NoEpochDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Table and marks ports
    input logic [    Banks-1:0] port_lookup_rd,
    input logic [    Banks-1:0] port_sweep_rd,
    input logic [    Banks-1:0] port_list_wr,
    input logic [    Banks-1:0] mark_write,
    input logic [WordAddrW-1:0] table_waddr,
    input logic [    WordW-1:0] table_wdata,
    input logic                 list_write,
    input logic [    BankW-1:0] list_write_bank,
    input logic [WordAddrW-1:0] wr_addr,
    input logic [    WordW-1:0] wr_data,
    input logic [TableAddrW-1:0] lookup_addr,
    input logic [   EntryW-1:0] lookup_entry,
    input logic                 lookup_forward,
    input logic [TableAddrW-1:0] sweep_addr,
    input logic [   EntryW-1:0] sweep_entry,
    input logic                 sweep_push,

    // Bank pool
    input logic [Banks-1:0]             bank_used,
    input logic [Banks-1:0]             bank_closing,
    input logic [Banks-1:0][SfTagW-1:0] bank_tag,
    input logic [Banks-1:0]             bank_mc_valid,
    input logic [Banks-1:0]             bank_mc,
    input logic                         hdr_take,
    input logic                         hdr_new,
    input logic [BankW-1:0]             hdr_bank,
    input logic                         hdr_mc_valid,
    input logic                         hdr_mc,
    input logic [TableAddrW-1:0]        hdr_base,
    input logic [ClassW-1:0]            hdr_class,
    input logic                         free_valid,
    input logic [BankW-1:0]             free_bank,
    input logic                         list_busy,
    input logic [BankW-1:0]             list_busy_bank,
    input logic                         sweep_busy,
    input logic [BankW-1:0]             sweep_bank,

    // References
    input logic ref_take,
    input logic ref_take_bank,
    input logic ref_release,
    input logic ref_release_bank,

    // List stream, input superframe and lookups
    input logic                s_list_tready,
    input logic                req_valid,
    input logic                req_ready,
    input logic [SfTagW-1:0]   req_sf,
    input logic [CarrierW-1:0] req_carrier,
    input logic [SlotW-1:0]    req_slot,
    input logic                rsp_valid,
    input logic                rsp_hit,
    input burst_t              rsp_burst,
    input logic [3:0]          lookups_in_flight,

    // NO_EPOCH queue
    input logic                     ne_push,
    input logic [NoEpochCountW-1:0] ne_count,

    // Side output
    input logic                side_valid,
    input logic                side_ready,
    input logic [CarrierW-1:0] side_carrier,
    input burst_t              side_burst
);

  localparam int unsigned LookupLatency = 5;
  localparam int unsigned ReadStage = 3;
  localparam int unsigned CloseCycles = 4400;
  localparam int unsigned TableWords = TableSlots / 2;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_list_tready && !req_ready)
  else $error("plan ready in reset");

  // Valid is a flop, low from the second edge of reset on. The check has no
  // reset of its own, so it needs a known start.
  logic in_reset;

  initial in_reset = 1'b0;

  always @(posedge clk) in_reset <= !rst_n;

  a_valid_low_in_reset :
  assert property (@(posedge clk) in_reset && !rst_n |-> !side_valid && !rsp_valid)
  else $error("plan valid in reset");

  // ---------------------------------------------------------------------------
  // Table and marks ports
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < Banks; b++) begin : g_port
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_lookup_rd[b] && port_sweep_rd[b]))
    else $error("table bank %0d read by a lookup and the sweep in one cycle", b);

    a_sweep_closing :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_sweep_rd[b] |-> bank_used[b] && bank_closing[b])
    else $error("sweep reads table bank %0d, which is not closing", b);

    // A lookup finds its bank two cycles before it reads it, and the bank
    // may start to close in between.
    a_lookup_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_lookup_rd[b] || mark_write[b]
        |-> bank_used[b] && $past(bank_used[b] && !bank_closing[b], ReadStage - 1))
    else $error("lookup reads or marks table bank %0d, which was not open", b);

    a_write_used :
    assert property (@(posedge clk) disable iff (!rst_n) port_list_wr[b] |-> bank_used[b])
    else $error("table bank %0d written while free", b);

    a_mark_not_swept :
    assert property (@(posedge clk) disable iff (!rst_n) !(mark_write[b] && port_sweep_rd[b]))
    else $error("marks of table bank %0d written while the sweep reads them", b);
  end

  a_one_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_list_wr))
  else $error("table writes into two banks in one cycle");

  // Lists are the only writer, into the bank of the list in progress. Each
  // list write reaches the table in the next cycle.
  a_list_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_write |-> list_busy && (list_write_bank == list_busy_bank))
  else $error("list write into table bank %0d without a list in progress there", list_write_bank);

  a_table_write_from_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|port_list_wr) == $past(list_write) && (!(|port_list_wr)
        || (port_list_wr[$past(list_write_bank)] && table_waddr == $past(wr_addr)
            && table_wdata == $past(wr_data))))
  else $error("table write that is not the list write of the cycle before");

  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(port_lookup_rd) && $onehot0(mark_write))
  else $error("lookup reads or marks in two table banks in one cycle");

  // A list writes only the words of its own slots.
  logic [WordAddrW-1:0] list_first_word;
  logic [WordAddrW-1:0] list_end_word;

  always_ff @(posedge clk) begin
    if (hdr_take) begin
      list_first_word <= hdr_base[TableAddrW-1:1];
      list_end_word   <= hdr_base[TableAddrW-1:1] + WordAddrW'(class_slots(hdr_class) / 2);
    end
  end

  a_list_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_write |-> (wr_addr >= list_first_word) && (wr_addr < list_end_word))
  else $error("list write at word %0d outside its list's words %0d to %0d", wr_addr,
              list_first_word, list_end_word - 1'b1);

  // ---------------------------------------------------------------------------
  // Table and marks model
  // ---------------------------------------------------------------------------
  // A freed bank's words read as X, so a read of a word that no list of the
  // bank's superframe has written fails too. A lookup that reads the word a
  // list writes in the same cycle must see the new word, and must take it
  // from the write rather than from the macro.
  logic [ WordW-1:0] table_model[Banks][TableWords];
  logic              looked_up  [Banks][TableSlots];
  logic [ BankW-1:0] lookup_bank_q;
  logic [ WordW-1:0] lookup_expect;
  logic              lookup_odd;
  logic              lookup_collision;
  logic [ WordW-1:0] sweep_expect;
  logic              sweep_odd;
  logic              sweep_looked;
  logic              lookup_due;
  logic              sweep_due;

  function automatic logic [BankW-1:0] bank_of(input logic [Banks-1:0] one_hot);
    for (int b = 0; b < Banks; b++) begin
      if (one_hot[b]) return BankW'(b);
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_due <= 1'b0;
      sweep_due  <= 1'b0;
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < int'(TableWords); w++) table_model[b][w] = 'x;
        for (int s = 0; s < int'(TableSlots); s++) looked_up[b][s] = 1'b0;
      end
    end else begin
      lookup_due <= |port_lookup_rd;
      sweep_due  <= |port_sweep_rd;
      if (|port_lookup_rd) begin
        lookup_bank_q    <= bank_of(port_lookup_rd);
        lookup_odd       <= lookup_addr[0];
        lookup_collision <= (|port_list_wr) && (bank_of(port_list_wr) == bank_of(port_lookup_rd))
                            && (table_waddr == lookup_addr[TableAddrW-1:1]);
        lookup_expect    <= ((|port_list_wr) && (bank_of(port_list_wr) == bank_of(port_lookup_rd))
                             && (table_waddr == lookup_addr[TableAddrW-1:1]))
                          ? table_wdata
                          : table_model[bank_of(port_lookup_rd)][lookup_addr[TableAddrW-1:1]];
      end
      if (|port_sweep_rd) begin
        sweep_expect <= table_model[sweep_bank][sweep_addr[TableAddrW-1:1]];
        sweep_looked <= looked_up[sweep_bank][sweep_addr];
        sweep_odd <= sweep_addr[0];
      end
      if (|port_list_wr) begin
        table_model[bank_of(port_list_wr)][table_waddr] = table_wdata;
      end
      if (|mark_write) begin
        looked_up[bank_of(mark_write)][lookup_addr] = 1'b1;
      end
      if (free_valid) begin
        for (int w = 0; w < int'(TableWords); w++) table_model[free_bank][w] = 'x;
        for (int s = 0; s < int'(TableSlots); s++) looked_up[free_bank][s] = 1'b0;
      end
    end
  end

  logic [EntryW-1:0] lookup_entry_expect;
  logic [EntryW-1:0] sweep_entry_expect;

  assign lookup_entry_expect = lookup_odd ? lookup_expect[WordW-1-:EntryW]
                                          : lookup_expect[EntryW-1:0];
  assign sweep_entry_expect  = sweep_odd ? sweep_expect[WordW-1-:EntryW]
                                         : sweep_expect[EntryW-1:0];

  a_lookup_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_due |-> !$isunknown(lookup_expect) && lookup_entry == lookup_entry_expect)
  else $error("lookup in table bank %0d took entry %h, the table holds %h", lookup_bank_q,
              lookup_entry, lookup_entry_expect);

  a_lookup_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_due |-> lookup_forward == lookup_collision)
  else $error("lookup %s the written word on a collision with a list write",
              lookup_collision ? "did not take" : "took");

  a_sweep_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_due |-> !$isunknown(sweep_expect) && sweep_entry == sweep_entry_expect)
  else $error("sweep took entry %h, the table holds %h", sweep_entry, sweep_entry_expect);

  // The sweep sends a record exactly when no lookup has marked its slot.
  a_sweep_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_due |-> sweep_push == (sweep_entry_expect[EntryW-1] && !sweep_looked))
  else $error("sweep %s a record whose slot was %s", sweep_push ? "sent" : "kept back",
              sweep_looked ? "looked up" : "never looked up");

  // Marks are written only by lookups, at their read stage.
  logic [LookupLatency-1:0] req_taken;

  a_mark_by_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|mark_write) || (|port_lookup_rd) |-> req_taken[ReadStage-1])
  else $error("table read or mark write without a lookup at its read stage");

  // ---------------------------------------------------------------------------
  // Repeated starts
  // ---------------------------------------------------------------------------
  // A request at or behind its carrier's last request of the same superframe
  // reads nothing, marks nothing and finds no record.
  logic [Carriers-1:0]             start_seen;
  logic [Carriers-1:0][SfTagW-1:0] start_sf;
  logic [Carriers-1:0][ SlotW-1:0] start_slot;
  logic                            repeated;
  logic [LookupLatency-1:0]        repeated_q;

  assign repeated = start_seen[req_carrier] && (start_sf[req_carrier] == req_sf)
                 && (req_slot <= start_slot[req_carrier]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= '0;
      repeated_q <= '0;
    end else begin
      repeated_q <= {repeated_q[LookupLatency-2:0], req_valid && req_ready && repeated};
      if (req_valid && req_ready) begin
        start_seen[req_carrier] <= 1'b1;
        start_sf[req_carrier]   <= req_sf;
        start_slot[req_carrier] <= req_slot;
      end
    end
  end

  a_repeat_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      repeated_q[ReadStage-1] |-> !(|port_lookup_rd) && !(|mark_write))
  else $error("repeated window start read the table or wrote a mark");

  a_repeat_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      repeated_q[LookupLatency-1] |-> !rsp_hit && (rsp_burst == '0))
  else $error("repeated window start answered with a record");

  // ---------------------------------------------------------------------------
  // Bank pool
  // ---------------------------------------------------------------------------
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_take && hdr_new |-> !bank_used[hdr_bank])
  else $error("table bank %0d allocated twice", hdr_bank);

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_take && !hdr_new |-> bank_used[hdr_bank] && !bank_closing[hdr_bank])
  else $error("list taken into table bank %0d, which is not open", hdr_bank);

  a_free_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> bank_used[free_bank] && bank_closing[free_bank]
                     && !(list_busy && (list_busy_bank == free_bank)))
  else $error("table bank %0d freed while not closing or still written", free_bank);

  a_closing_used :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_closing & ~bank_used) == '0)
  else $error("free table bank marked closing");

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b1 = 0; b1 < Banks; b1++) begin
        for (int b2 = b1 + 1; b2 < Banks; b2++) begin
          a_unique_tag :
          assert (!(bank_used[b1] && !bank_closing[b1] && bank_used[b2] && !bank_closing[b2]
                    && (bank_tag[b1] == bank_tag[b2])))
          else $error("open table banks %0d and %0d share superframe tag %0d", b1, b2, bank_tag[b1]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODCOD references of the table banks
  // ---------------------------------------------------------------------------
  // Each table bank holds at most one reference, from the take of its first
  // list to the release after its close, and a release names the bank taken.
  logic [Banks-1:0] holds_ref;
  logic [Banks-1:0] holds_bank;
  logic [1:0][BankW+1:0] outstanding;
  logic             release_due;
  logic             release_due_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holds_ref   <= '0;
      outstanding <= '0;
      release_due <= 1'b0;
    end else begin
      release_due      <= free_valid && holds_ref[free_bank];
      release_due_bank <= holds_bank[free_bank];
      if (ref_take) begin
        holds_ref[hdr_bank]  <= 1'b1;
        holds_bank[hdr_bank] <= ref_take_bank;
      end
      if (free_valid) begin
        holds_ref[free_bank] <= 1'b0;
      end
      for (int m = 0; m < 2; m++) begin
        outstanding[m] <= outstanding[m] + (BankW + 2)'(ref_take && (ref_take_bank == 1'(m)))
                        - (BankW + 2)'(ref_release && (ref_release_bank == 1'(m)));
      end
    end
  end

  a_take_first_list :
  assert property (@(posedge clk) disable iff (!rst_n) ref_take |-> hdr_take && hdr_new)
  else $error("MODCOD reference taken without a new table bank");

  a_take_when_chosen :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_take && hdr_new && hdr_mc_valid |-> ref_take && (ref_take_bank == hdr_mc))
  else $error("first list chose a MODCOD bank without taking its reference");

  a_take_matches_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_take && hdr_new |=> (bank_mc_valid[$past(hdr_bank)] == $past(ref_take))
                              && (!$past(ref_take) || bank_mc[$past(hdr_bank)] == $past(ref_take_bank)))
  else $error("table bank's MODCOD choice disagrees with its reference");

  a_release_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_release == release_due && (!ref_release || ref_release_bank == release_due_bank))
  else $error("MODCOD reference release without the close of a table bank that holds one");

  for (genvar m = 0; m < 2; m++) begin : g_mc
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_release && (ref_release_bank == 1'(m)) |-> outstanding[m] != '0)
    else $error("MODCOD bank %0d released more often than taken by the plan", m);
  end

  // ---------------------------------------------------------------------------
  // Lookups: every request is answered, in order, after a fixed latency
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_taken <= '0;
    end else begin
      req_taken <= {req_taken[LookupLatency-2:0], req_valid && req_ready};
    end
  end

  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == req_taken[LookupLatency-1])
  else $error("lookup answer not %0d cycles after its request", LookupLatency);

  // Requests wait only while the NO_EPOCH queue could not take a burst from
  // every lookup in flight and the one on offer, and the queue never
  // overflows.
  logic [NoEpochCountW+2:0] ne_claims;

  assign ne_claims = (NoEpochCountW + 3)'(ne_count) + (NoEpochCountW + 3)'($countones(lookups_in_flight));

  a_ready_with_room :
  assert property (@(posedge clk) rst_n |-> req_ready == (ne_claims < (NoEpochCountW + 3)'(NoEpochDepth)))
  else $error("lookup request ready %0d with %0d NO_EPOCH claims", req_ready, ne_claims);

  a_no_epoch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ne_push |-> ne_count < NoEpochCountW'(NoEpochDepth))
  else $error("NO_EPOCH burst pushed into a full queue");

  // ---------------------------------------------------------------------------
  // Side bursts hold until taken
  // ---------------------------------------------------------------------------
  a_side_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_valid && !side_ready |=> side_valid && $stable(side_carrier) && $stable(side_burst))
  else $error("side burst changed before it was taken");

  a_side_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_valid |-> side_burst.status inside {StatusLate, StatusGap, StatusNoEpoch})
  else $error("side burst with status %0d", side_burst.status);

  // ---------------------------------------------------------------------------
  // Close time
  // ---------------------------------------------------------------------------
  // A closing bank is freed within 4,400 cycles, not counting the cycles in
  // which the side output holds a burst back, the bank is blocked by a list
  // still being written, or the sweep closes another bank (when cur moves on
  // by more than one superframe at once).
  logic [Banks-1:0][12:0] close_age;
  logic                   side_stall;

  assign side_stall = side_valid && !side_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_age <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (!bank_closing[b] || (free_valid && free_bank == BankW'(b))) begin
          close_age[b] <= '0;
        end else if (!side_stall && !(list_busy && list_busy_bank == BankW'(b))
                     && !(sweep_busy && sweep_bank != BankW'(b)) && close_age[b] != '1) begin
          close_age[b] <= close_age[b] + 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_close
    a_close_time :
    assert property (@(posedge clk) disable iff (!rst_n) close_age[b] <= 13'(CloseCycles))
    else $error("table bank %0d not freed within %0d cycles of its close", b, CloseCycles);
  end

endmodule
