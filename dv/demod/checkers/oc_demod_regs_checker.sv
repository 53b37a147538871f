// =============================================================================
// oc_demod_regs_checker.sv : register block assertions
// =============================================================================

// Bound into oc_demod_regs (dv/demod/checkers/oc_demod_binds_a.sv). Checks the
// register port handshakes, irq against its causes, the bank reference counts
// and the protection of a referenced MODCOD bank.
module oc_demod_regs_checker
  import oc_demod_pkg::*;
#(
    parameter int unsigned RefCountW = 12
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_arready,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic       s_axil_rvalid,
    input logic       s_axil_rready,
    input logic       irq,

    // Interrupt causes and enables
    input logic [IrqCauses-1:0] irq_status,
    input logic [IrqCauses-1:0] irq_enable,

    // References: takes and releases of each source, and the counts
    input logic [2:0]                take,
    input logic [2:0]                take_bank,
    input logic [2:0]                release_ref,
    input logic [2:0]                release_bank,
    input logic [1:0][RefCountW-1:0] ref_count,

    // Bank contents and writes
    input logic [1:0]                           epoch_valid,
    input logic [1:0][EpochW-1:0]               epoch_first,
    input logic [1:0][Modcods-1:0][$bits(modcod_entry_t)-1:0] bank_words,
    input logic                                 write_fire,
    input logic                                 write_error,
    input logic                                 write_refused,
    input logic                                 read_fire,
    input logic [31:0]                          read_data
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic in_reset;
  logic reset_seen;

  // The reset flags have no reset of their own, so they need a known start.
  initial begin
    in_reset   = 1'b0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    in_reset   <= !rst_n;
    reset_seen <= reset_seen || !rst_n;
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("register port ready in reset");

  // irq is checked one edge late, because it is a register that falls at the
  // first edge of reset.
  a_irq_low_in_reset :
  assert property (@(posedge clk) in_reset |-> !irq)
  else $error("irq high in reset");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  // Holds in every cycle once the first edge of reset has passed
  a_irq_follows_causes :
  assert property (@(posedge clk) reset_seen |-> irq == |(irq_status & irq_enable))
  else $error("irq %b with IRQ_STATUS %03h and IRQ_ENABLE %03h", $sampled(irq),
              $sampled(irq_status), $sampled(irq_enable));

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response changed before it was taken");

  a_write_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire |=> s_axil_bvalid && (s_axil_bresp == ($past(write_error) ? 2'b10 : 2'b00)))
  else $error("write answered with the wrong response code");

  // Every read answers OKAY, also at an address that is not listed.
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire |=> s_axil_rvalid && (s_axil_rresp == 2'b00) && (s_axil_rdata == $past(read_data)))
  else $error("read answered with a response code other than OKAY or with the wrong data");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata)
                                          && $stable(s_axil_rresp))
  else $error("read response changed before it was taken");

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  logic [1:0][2:0] takes;
  logic [1:0][2:0] releases;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      takes[b]    = '0;
      releases[b] = '0;
      for (int s = 0; s < 3; s++) begin
        takes[b]    = takes[b] + 3'(take[s] && (take_bank[s] == 1'(b)));
        releases[b] = releases[b] + 3'(release_ref[s] && (release_bank[s] == 1'(b)));
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (RefCountW + 1)'(releases[b]) <= (RefCountW + 1)'(ref_count[b]) + (RefCountW + 1)'(takes[b]))
    else $error("bank %0d reference count underflows (count %0d, takes %0d, releases %0d)",
                b, ref_count[b], takes[b], releases[b]);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (RefCountW + 1)'(ref_count[b]) + (RefCountW + 1)'(takes[b])
        <= (RefCountW + 1)'((1 << RefCountW) - 1) + (RefCountW + 1)'(releases[b]))
    else $error("bank %0d reference count overflows", b);

    // A bank referenced in a cycle (by its count or a take in that cycle)
    // keeps its tag and its entries into the next cycle.
    a_referenced_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ref_count[b] != '0) || (takes[b] != '0)
        |=> $stable(epoch_valid[b]) && $stable(epoch_first[b]) && $stable(bank_words[b]))
    else $error("referenced MODCOD bank %0d changed", b);
  end

  a_refused_write_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire && write_refused
      |=> $stable(epoch_valid) && $stable(epoch_first) && $stable(bank_words))
  else $error("refused bank write changed a bank");

  a_refused_write_error :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire && write_refused |-> write_error)
  else $error("refused bank write not answered with SLVERR");

endmodule
