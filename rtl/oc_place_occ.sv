// =============================================================================
// oc_place_occ.sv : carrier occupancy and per-class free slots
// =============================================================================

module oc_place_occ
  import oc_pkg::*;
#(
    parameter  int unsigned Carriers    = NumCarriers,
    parameter  int unsigned Units       = NumUnits,
    parameter  int unsigned Classes     = NumClasses,
    parameter  int unsigned GroupSize   = 32,
    parameter  int unsigned Groups      = 10,
    localparam int unsigned SlotIdxW    = $clog2(Units),
    localparam int unsigned CarrierIdxW = $clog2(Carriers)
) (
    input logic clk,
    input logic rst_n,

    // Plan start
    input logic                             clear,
    input logic [Classes-1:0][Carriers-1:0] class_carriers,

    // Search reads
    input  class_t                             free_class,
    output logic   [ Units-1:0]                free_slots,
    input  logic   [Groups-1:0][GroupSize-1:0] column_select,
    output logic   [Groups-1:0][ Carriers-1:0] column,

    // Placement
    input logic                     take,
    input class_t                   take_class,
    input logic   [   SlotIdxW-1:0] take_slot,
    input logic   [CarrierIdxW-1:0] take_carrier,
    input logic                     take_last,

    // Classes with a free slot after this cycle
    output logic [Classes-1:0] class_free
);

  // ---------------------------------------------------------------------------
  // Free-slot vectors
  // ---------------------------------------------------------------------------
  localparam int unsigned ClassCodes = 1 << ClassW;

  // Class codes without a grid have no free slot.
  logic [ClassCodes-1:0][Units-1:0] free;

  for (genvar k = 0; k < Classes; k++) begin : g_class
    localparam int unsigned Slots = Units >> k;

    logic [Slots-1:0] free_q;
    logic [Slots-1:0] free_next;

    always_comb begin
      free_next = free_q;
      if (clear) begin
        free_next = {Slots{|class_carriers[k]}};
      end else if (take && take_last && take_class == class_t'(k)) begin
        for (int unsigned j = 0; j < Slots; j++) begin
          if (take_slot == SlotIdxW'(j)) begin
            free_next[j] = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_q <= '0;
      end else begin
        free_q <= free_next;
      end
    end

    assign free[k] = Units'(free_q);

    // Taken from the next state, so that the allocator can register it and
    // still see a class filled in the response cycle from the next cycle on.
    assign class_free[k] = |free_next;
  end

  for (genvar k = Classes; k < ClassCodes; k++) begin : g_no_class
    assign free[k] = '0;
  end

  assign free_slots = free[free_class];

  // ---------------------------------------------------------------------------
  // Occupancy columns
  // ---------------------------------------------------------------------------
  // Column j holds slot j of every carrier on its own class grid. Only the
  // written vector is cleared at plan start, and a column that is not
  // written reads as empty.
  logic [   Units-1:0][Carriers-1:0] occupied;
  logic [   Units-1:0]               written;

  logic [Carriers-1:0]               take_onehot;

  assign take_onehot = Carriers'(1) << take_carrier;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (clear) begin
      written <= '0;
    end else if (take) begin
      for (int unsigned j = 0; j < Units; j++) begin
        if (take_slot == SlotIdxW'(j)) begin
          written[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < Units; j++) begin
      if (take && take_slot == SlotIdxW'(j)) begin
        occupied[j] <= (written[j] ? occupied[j] : '0) | take_onehot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column reads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      column[g] = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        if (g * GroupSize + i < Units) begin
          column[g] |= (column_select[g][i] & written[g*GroupSize+i]) ?
              occupied[g*GroupSize+i] : '0;
        end
      end
    end
  end

endmodule
