// =============================================================================
// oc_demod_ring.sv : per-carrier sample rings in pair and parity banks
// =============================================================================

module oc_demod_ring
  import oc_demod_pkg::*;
#(
    parameter  int unsigned NumCarriers = oc_demod_pkg::Carriers,
    parameter  int unsigned Depth       = oc_demod_pkg::RingDepth,
    localparam int unsigned Pairs       = NumCarriers / 2,
    localparam int unsigned PairW       = $clog2(Pairs),
    localparam int unsigned AddrW       = $clog2(Depth),
    localparam int unsigned RowW        = AddrW - 1,
    localparam int unsigned BankW       = AddrW
) (
    input logic clk,
    input logic rst_n,

    // Write from the ingest
    input logic                 write,
    input logic [ CarrierW-1:0] write_carrier,
    input logic [RingAddrW-1:0] write_addr,
    input logic [    BeatW-1:0] write_data,

    // Reads
    oc_demod_ring_read_if.ring uw_read,
    oc_demod_ring_read_if.ring track_read
);

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  // The UW engine reads both parity banks of its pair, so the pipeline is
  // held off any bank of that pair.
  logic uw_take;
  logic track_take;

  assign uw_read.ready = rst_n;
  assign track_read.ready = rst_n &&
      !(uw_read.valid && (uw_read.carrier[CarrierW-1:1] == track_read.carrier[CarrierW-1:1]));

  assign uw_take = uw_read.valid && uw_read.ready;
  assign track_take = track_read.valid && track_read.ready;

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------
  logic             uw_valid_q;
  logic [PairW-1:0] uw_pair_q;
  logic             uw_half_q;
  logic [AddrW-1:0] uw_addr_q;
  logic             track_valid_q;
  logic [PairW-1:0] track_pair_q;
  logic             track_half_q;
  logic [AddrW-1:0] track_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uw_valid_q    <= 1'b0;
      track_valid_q <= 1'b0;
    end else begin
      uw_valid_q    <= uw_take;
      track_valid_q <= track_take;
    end
  end

  always_ff @(posedge clk) begin
    if (uw_take) begin
      uw_pair_q <= uw_read.carrier[PairW:1];
      uw_half_q <= uw_read.carrier[0];
      uw_addr_q <= uw_read.addr[AddrW-1:0];
    end
    if (track_take) begin
      track_pair_q <= track_read.carrier[PairW:1];
      track_half_q <= track_read.carrier[0];
      track_addr_q <= track_read.addr[AddrW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Bank addresses
  // ---------------------------------------------------------------------------
  // Beat a of a carrier sits in the bank of parity a[0] at row a >> 1. For an
  // odd a the next beat is in the even bank one row further on.
  logic [RowW-1:0] uw_row   [2];
  logic [RowW-1:0] track_row;

  assign uw_row[1] = uw_addr_q[AddrW-1:1];
  assign uw_row[0] = uw_row[1] + RowW'(uw_addr_q[0]);
  assign track_row = track_addr_q[AddrW-1:1];

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [BeatW-1:0] bank_data[Pairs][2];

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      logic             read_uw;
      logic             read_track;
      logic             bank_re;
      logic [BankW-1:0] bank_raddr;
      logic             bank_we;

      assign read_uw = uw_valid_q && (uw_pair_q == PairW'(pair));
      assign read_track = track_valid_q && (track_pair_q == PairW'(pair)) &&
          (track_addr_q[0] == 1'(parity));
      assign bank_re = read_uw || read_track;
      assign bank_raddr = read_uw ? {uw_half_q, uw_row[parity]} : {track_half_q, track_row};
      assign bank_we = write && (write_carrier[PairW:1] == PairW'(pair)) &&
          (write_addr[0] == 1'(parity));

      oc_ram_1r1w #(
          .Depth(Depth),
          .Width(BeatW)
      ) u_bank (
          .clk  (clk),
          .re   (bank_re),
          .raddr(bank_raddr),
          .rdata(bank_data[pair][parity]),
          .we   (bank_we),
          .waddr({write_carrier[0], write_addr[AddrW-1:1]}),
          .wdata(write_data)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic             uw_rsp_q;
  logic [PairW-1:0] uw_rsp_pair_q;
  logic             uw_rsp_parity_q;
  logic             track_rsp_q;
  logic [PairW-1:0] track_rsp_pair_q;
  logic             track_rsp_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uw_rsp_q    <= 1'b0;
      track_rsp_q <= 1'b0;
    end else begin
      uw_rsp_q    <= uw_valid_q;
      track_rsp_q <= track_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (uw_valid_q) begin
      uw_rsp_pair_q   <= uw_pair_q;
      uw_rsp_parity_q <= uw_addr_q[0];
    end
    if (track_valid_q) begin
      track_rsp_pair_q   <= track_pair_q;
      track_rsp_parity_q <= track_addr_q[0];
    end
  end

  assign uw_read.rsp_valid    = uw_rsp_q;
  assign uw_read.data         = bank_data[uw_rsp_pair_q][uw_rsp_parity_q];
  assign uw_read.data_next    = bank_data[uw_rsp_pair_q][!uw_rsp_parity_q];

  assign track_read.rsp_valid = track_rsp_q;
  assign track_read.data      = bank_data[track_rsp_pair_q][track_rsp_parity_q];
  assign track_read.data_next = '0;

endmodule
