// =============================================================================
// oc_demod_window_pool.sv : window pool entries, links and burst store
// =============================================================================

module oc_demod_window_pool
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Windows = 256,
    parameter  int unsigned FieldsW = 43,
    localparam int unsigned EntryW  = $clog2(Windows)
) (
    input logic clk,
    input logic rst_n,

    // Free entries
    input  logic              take,
    output logic              free_valid,
    output logic [EntryW-1:0] free_entry,
    input  logic              answer_free,
    input  logic [EntryW-1:0] answer_entry,
    input  logic              pop_free,
    input  logic [EntryW-1:0] pop_entry,

    // Fields of ended windows
    input  logic               field_write,
    input  logic [ EntryW-1:0] field_waddr,
    input  logic [FieldsW-1:0] field_wdata,
    input  logic               field_read,
    input  logic [ EntryW-1:0] field_raddr,
    output logic [FieldsW-1:0] field_rdata,
    output logic [ EntryW-1:0] link_rdata,

    // List links
    input logic              link_write,
    input logic [EntryW-1:0] link_waddr,
    input logic [EntryW-1:0] link_wdata,

    // Burst records
    input  logic              burst_write,
    input  logic [EntryW-1:0] burst_waddr,
    input  burst_t            burst_wdata,
    input  logic              burst_read,
    input  logic [EntryW-1:0] burst_raddr,
    output burst_t            burst_rdata
);

  // ---------------------------------------------------------------------------
  // Free set
  // ---------------------------------------------------------------------------
  // The next entry to hand out is found a cycle ahead, from the set without
  // the entry on offer, so that a start only takes a register.
  logic [Windows-1:0] free;
  logic [Windows-1:0] offer;
  logic [Windows-1:0] others;
  logic               others_any;
  logic [ EntryW-1:0] others_first;

  assign offer  = free_valid ? (Windows'(1) << free_entry) : '0;
  assign others = free & ~offer;

  // Lowest entry of the others, from a prefix of ORs
  always_comb begin
    logic [Windows-1:0] below;
    logic [Windows-1:0] first;
    below = others;
    for (int distance = 1; distance < Windows; distance = distance * 2) begin
      below = below | (below << distance);
    end
    first        = others & ~(below << 1);
    others_any   = others != '0;
    others_first = '0;
    for (int e = 0; e < Windows; e++) begin
      if (first[e]) begin
        others_first = others_first | EntryW'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free       <= '1;
      free_valid <= 1'b1;
      free_entry <= '0;
    end else begin
      for (int e = 0; e < Windows; e++) begin
        if ((answer_free && (answer_entry == EntryW'(e))) || (pop_free && (pop_entry == EntryW'(e))))
        begin
          free[e] <= 1'b1;
        end else if (take && offer[e]) begin
          free[e] <= 1'b0;
        end
      end
      if (take || !free_valid) begin
        free_valid <= others_any;
        free_entry <= others_first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window fields and links
  // ---------------------------------------------------------------------------
  oc_ram_1r1w #(
      .Depth(Windows),
      .Width(FieldsW)
  ) u_fields (
      .clk  (clk),
      .re   (field_read),
      .raddr(field_raddr),
      .rdata(field_rdata),
      .we   (field_write),
      .waddr(field_waddr),
      .wdata(field_wdata)
  );

  oc_ram_1r1w #(
      .Depth(Windows),
      .Width(EntryW)
  ) u_links (
      .clk  (clk),
      .re   (field_read),
      .raddr(field_raddr),
      .rdata(link_rdata),
      .we   (link_write),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  // ---------------------------------------------------------------------------
  // Burst store
  // ---------------------------------------------------------------------------
  oc_ram_1r1w #(
      .Depth(Windows),
      .Width($bits(burst_t))
  ) u_bursts (
      .clk  (clk),
      .re   (burst_read),
      .raddr(burst_raddr),
      .rdata(burst_rdata),
      .we   (burst_write),
      .waddr(burst_waddr),
      .wdata(burst_wdata)
  );

endmodule
