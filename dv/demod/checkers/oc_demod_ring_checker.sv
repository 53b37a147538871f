// =============================================================================
// oc_demod_ring_checker.sv : sample ring port assertions
// =============================================================================

module oc_demod_ring_checker
  import oc_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 write,
    input logic [ CarrierW-1:0] write_carrier,
    input logic [RingAddrW-1:0] write_addr,
    input logic [    BeatW-1:0] write_data,

    input logic                 uw_valid,
    input logic                 uw_ready,
    input logic [ CarrierW-1:0] uw_carrier,
    input logic [RingAddrW-1:0] uw_addr,
    input logic                 uw_rsp_valid,
    input logic [    BeatW-1:0] uw_data,
    input logic [    BeatW-1:0] uw_data_next,

    input logic                 track_valid,
    input logic                 track_ready,
    input logic [ CarrierW-1:0] track_carrier,
    input logic [RingAddrW-1:0] track_addr,
    input logic                 track_rsp_valid,
    input logic [    BeatW-1:0] track_data
);

  logic uw_take;
  logic track_take;
  logic uw_written;
  logic track_written;

  assign uw_take    = uw_valid && uw_ready;
  assign track_take = track_valid && track_ready;

  // ---------------------------------------------------------------------------
  // Positions written since reset
  // ---------------------------------------------------------------------------
  logic [RingDepth-1:0] written[Carriers];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Carriers; c++) begin
        written[c] <= '0;
      end
    end else if (write) begin
      written[write_carrier][write_addr] <= 1'b1;
    end
  end

  // A write in the cycle of the request lands before the bank is read
  assign uw_written = written[uw_carrier][uw_addr] ||
      (write && (write_carrier == uw_carrier) && (write_addr == uw_addr));
  assign track_written = written[track_carrier][track_addr] ||
      (write && (write_carrier == track_carrier) && (write_addr == track_addr));

  // ---------------------------------------------------------------------------
  // Data last written per position
  // ---------------------------------------------------------------------------
  // A read returns the beat last written at its position, a write in the
  // cycle of the request included. The UW engine's second beat is checked
  // only where its position was written.
  logic [    BeatW-1:0] contents        [Carriers] [RingDepth];
  logic [RingAddrW-1:0] uw_next_addr;
  logic                 uw_next_written;
  logic [    BeatW-1:0] uw_expect       [       2];
  logic [    BeatW-1:0] uw_next_expect  [       2];
  logic [    BeatW-1:0] track_expect    [       2];
  logic                 uw_next_check   [       2];

  assign uw_next_addr = uw_addr + 1'b1;
  assign uw_next_written = written[uw_carrier][uw_next_addr] ||
      (write && (write_carrier == uw_carrier) && (write_addr == uw_next_addr));

  function automatic logic [BeatW-1:0] latest(input logic [CarrierW-1:0] carrier,
                                              input logic [RingAddrW-1:0] addr);
    if (write && (write_carrier == carrier) && (write_addr == addr)) begin
      return write_data;
    end
    return contents[carrier][addr];
  endfunction

  always_ff @(posedge clk) begin
    if (write) begin
      contents[write_carrier][write_addr] <= write_data;
    end
    uw_expect[0]      <= latest(uw_carrier, uw_addr);
    uw_expect[1]      <= uw_expect[0];
    uw_next_expect[0] <= latest(uw_carrier, uw_next_addr);
    uw_next_expect[1] <= uw_next_expect[0];
    uw_next_check[0]  <= uw_take && uw_next_written;
    uw_next_check[1]  <= uw_next_check[0];
    track_expect[0]   <= latest(track_carrier, track_addr);
    track_expect[1]   <= track_expect[0];
  end

  a_uw_data :
  assert property (@(posedge clk) disable iff (!rst_n) uw_rsp_valid |-> uw_data == uw_expect[1])
  else $error("%m: UW read data differ from the beat written there");

  a_uw_next_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      uw_rsp_valid && uw_next_check[1] |-> uw_data_next == uw_next_expect[1])
  else $error("%m: UW read's second beat differs from the beat written there");

  a_track_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_rsp_valid |-> track_data == track_expect[1])
  else $error("%m: pipeline read data differ from the beat written there");

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write))
  else $error("%m: ring write enable unknown");

  a_write_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !$isunknown(
      {write_carrier, write_addr}
  ))
  else $error("%m: ring write address unknown");

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  a_uw_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> uw_ready)
  else $error("%m: UW engine refused outside reset");

  a_track_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (track_ready == !(uw_valid && (uw_carrier[CarrierW-1:1] == track_carrier[CarrierW-1:1]))))
  else $error("%m: pipeline ready does not follow the UW engine's carrier pair");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !uw_ready && !track_ready)
  else $error("%m: ring read ready in reset");

  // ---------------------------------------------------------------------------
  // Read latency
  // ---------------------------------------------------------------------------
  a_uw_latency :
  assert property (@(posedge clk) disable iff (!rst_n) uw_take |-> ##2 uw_rsp_valid)
  else $error("%m: UW read data not two cycles after the request");

  a_track_latency :
  assert property (@(posedge clk) disable iff (!rst_n) track_take |-> ##2 track_rsp_valid)
  else $error("%m: pipeline read data not two cycles after the request");

  a_uw_rsp_cause :
  assert property (@(posedge clk) disable iff (!rst_n) uw_rsp_valid |-> $past(uw_take, 2))
  else $error("%m: UW read data without a request");

  a_track_rsp_cause :
  assert property (@(posedge clk) disable iff (!rst_n) track_rsp_valid |-> $past(track_take, 2))
  else $error("%m: pipeline read data without a request");

  // ---------------------------------------------------------------------------
  // Reads of written positions
  // ---------------------------------------------------------------------------
  // The UW engine's second beat can lie past the region and is not checked
  a_uw_written :
  assert property (@(posedge clk) disable iff (!rst_n) uw_take |-> uw_written)
  else
    $error(
        "%m: UW read of carrier %0d position %0d never written",
        $sampled(
            uw_carrier
        ),
        $sampled(
            uw_addr
        )
    );

  a_track_written :
  assert property (@(posedge clk) disable iff (!rst_n) track_take |-> track_written)
  else
    $error(
        "%m: pipeline read of carrier %0d position %0d never written",
        $sampled(
            track_carrier
        ),
        $sampled(
            track_addr
        )
    );

endmodule
