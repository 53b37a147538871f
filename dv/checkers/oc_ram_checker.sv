// =============================================================================
// oc_ram_checker.sv : RAM wrapper access assertions
// =============================================================================

module oc_ram_checker #(
    parameter int unsigned Depth = 256
) (
    input logic                     clk,
    input logic                     read_en,
    input logic [$clog2(Depth)-1:0] read_addr,
    input logic                     write_en,
    input logic [$clog2(Depth)-1:0] write_addr
);

  localparam int unsigned AddrW = $clog2(Depth);

  // The wrappers have no reset, so an enable that is X before the unit's
  // reset is not flagged. Addresses are checked once an enable is asserted.
  a_read_addr_known :
  assert property (@(posedge clk) read_en |-> !$isunknown(read_addr))
  else $error("RAM read address unknown");

  a_write_addr_known :
  assert property (@(posedge clk) write_en |-> !$isunknown(write_addr))
  else $error("RAM write address unknown");

  // Only a depth short of a power of two leaves addresses to check
  if (Depth < 2 ** AddrW) begin : g_range
    a_read_addr_range :
    assert property (@(posedge clk) read_en |-> read_addr <= AddrW'(Depth - 1))
    else $error("RAM read address %0d beyond depth %0d", $sampled(read_addr), Depth);

    a_write_addr_range :
    assert property (@(posedge clk) write_en |-> write_addr <= AddrW'(Depth - 1))
    else $error("RAM write address %0d beyond depth %0d", $sampled(write_addr), Depth);
  end

endmodule
