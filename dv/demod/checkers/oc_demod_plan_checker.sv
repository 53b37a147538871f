// =============================================================================
// oc_demod_plan_checker.sv : burst plan assertions
// =============================================================================

// Bound into oc_demod_plan (dv/demod/checkers/oc_demod_binds_a.sv). Checks the
// bank ports, the bank pool, the MODCOD references of the table banks, the
// lookup timing, the side output handshake and the close time.
module oc_demod_plan_checker
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Banks = ListSuperframes,
    localparam int unsigned BankW = $clog2(Banks)
) (
    input logic clk,
    input logic rst_n,

    // Bank ports
    input logic [Banks-1:0] port_lookup_rd,
    input logic [Banks-1:0] port_lookup_wr,
    input logic [Banks-1:0] port_sweep_rd,
    input logic [Banks-1:0] port_list_wr,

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
    input logic                         free_valid,
    input logic [BankW-1:0]             free_bank,
    input logic                         list_busy,
    input logic [BankW-1:0]             list_busy_bank,
    input logic [SlotW-1:0]             list_wp,
    input logic [SlotW-1:0]             list_slots,
    input logic                         sweep_busy,
    input logic [BankW-1:0]             sweep_bank,

    // References
    input logic ref_take,
    input logic ref_take_bank,
    input logic ref_release,
    input logic ref_release_bank,

    // List stream and lookups
    input logic s_list_tready,
    input logic req_valid,
    input logic req_ready,
    input logic rsp_valid,

    // Side output
    input logic                side_valid,
    input logic                side_ready,
    input logic [CarrierW-1:0] side_carrier,
    input burst_t              side_burst
);

  localparam int unsigned LookupLatency = 5;
  localparam int unsigned CloseCycles = 4400;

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
  // One access per single-port bank and cycle
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < Banks; b++) begin : g_port
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0({port_lookup_rd[b], port_lookup_wr[b], port_sweep_rd[b], port_list_wr[b]}))
    else $error("table bank %0d has two accesses in one cycle", b);

    // Lists are written only into open banks or the bank of the list in
    // progress, and the sweep reads only closing banks.
    a_sweep_closing :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_sweep_rd[b] |-> bank_used[b] && bank_closing[b])
    else $error("sweep reads table bank %0d, which is not closing", b);

    a_list_write_used :
    assert property (@(posedge clk) disable iff (!rst_n) port_list_wr[b] |-> bank_used[b])
    else $error("list write into free table bank %0d", b);
  end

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

  // A list writes only its own slots.
  a_list_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|port_list_wr) |-> list_wp < list_slots)
  else $error("list write at slot %0d of a list of %0d slots", list_wp, list_slots);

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
  logic [LookupLatency-1:0] req_taken;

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
