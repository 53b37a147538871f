// =============================================================================
// oc_place_timeline.sv : terminal timeline rows with guard marking
// =============================================================================

module oc_place_timeline
  import oc_pkg::*;
#(
    parameter  int unsigned Units   = NumUnits,
    parameter  int unsigned Rows    = NumSlots,
    localparam int unsigned RowIdxW = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    // Plan start
    input logic clear,

    // Stage 0: registered request reads its row
    input logic               stage0,
    input logic [RowIdxW-1:0] read_row,
    input logic               read_row_new,

    // Stage 1: row as the search sees it
    input  logic             stage1,
    input  logic             row_new,
    input  logic             seed,
    output logic [Units-1:0] row,

    // Stage 4: placed burst
    input logic                 place,
    input logic   [RowIdxW-1:0] place_row,
    input unit_t                place_start,
    input class_t               place_class
);

  // ---------------------------------------------------------------------------
  // Row store
  // ---------------------------------------------------------------------------
  logic               read;
  logic               ram_en;
  logic               ram_we;
  logic [RowIdxW-1:0] ram_addr;
  logic [  Units-1:0] ram_rdata;

  logic               mark;
  logic [RowIdxW-1:0] mark_row;
  logic               pending;
  logic [RowIdxW-1:0] pending_row;
  logic [  Units-1:0] pending_data;

  // A read for a new request wins the port. The pending write then goes in
  // the next cycle, which is stage 1 and never holds a read.
  assign read     = stage0 & ~read_row_new;
  assign ram_we   = pending & ~read;
  assign ram_en   = read | pending;
  assign ram_addr = read ? read_row : pending_row;

  oc_ram_1rw #(
      .Depth(Rows),
      .Width(Units)
  ) u_rows (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(pending_data),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Row source
  // ---------------------------------------------------------------------------
  // A request for the row in the mark stage or still waiting in the pending
  // write takes the row from pending_data instead of the RAM. Either way
  // pending_data holds it by stage 1.
  logic forward_q;

  always_ff @(posedge clk) begin
    if (stage0) begin
      forward_q <= (mark & (mark_row == read_row)) | (pending & (pending_row == read_row));
    end
  end

  always_comb begin
    if (row_new) begin
      row = Units'(seed);
    end else if (forward_q) begin
      row = pending_data;
    end else begin
      row = ram_rdata;
    end
  end

  logic [Units-1:0] row_q;

  always_ff @(posedge clk) begin
    if (stage1) begin
      row_q <= row;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst and guard marks
  // ---------------------------------------------------------------------------
  // The marks are made one cycle after the placement (the mark stage), from
  // registered values, to keep the wide compare off the placement path. The
  // next request reads its row no sooner than that cycle and forwards from
  // the mark stage, and row_q still holds the placed row then.
  unit_t             mark_start;
  logic  [  UnitW:0] guard_after;
  logic  [Units-1:0] marks;
  logic  [Units-1:0] mark_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark <= 1'b0;
    end else begin
      mark <= place & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (place) begin
      mark_row <= place_row;
      mark_start <= place_start;
      guard_after <= {1'b0, place_start} + ((UnitW + 1)'(1) << place_class);
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < Units; u++) begin
      marks[u] = ((UnitW + 1)'(u + 1) >= {1'b0, mark_start}) & ((UnitW + 1)'(u) <= guard_after);
    end
  end

  assign mark_data = row_q | marks;

  // ---------------------------------------------------------------------------
  // Pending write
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (clear) begin
      pending <= 1'b0;
    end else if (mark) begin
      pending <= 1'b1;
    end else if (ram_we) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mark) begin
      pending_row  <= mark_row;
      pending_data <= mark_data;
    end
  end

endmodule
