// =============================================================================
// oc_formal_props.sv : proved bank swap and placement properties
// =============================================================================

module oc_formal_props
  import oc_pkg::*;
#(
    localparam int unsigned BankW = NumCarriers * (1 + ClassW)
        + NumModcods * (Esn0W + PayloadW + RecipW)
        + NumGroups * (2 * SlotCountW + WeightW)
) (
    input logic clk,
    input logic rst_n,

    // Bank swap
    input logic               swap_req,
    input logic               swap_done,
    input logic               bank_swap,
    input logic               commit_pending,
    input logic               shadow_write,
    input logic   [BankW-1:0] active_bank,
    input logic   [BankW-1:0] shadow_bank,
    input epoch_t             epoch,

    // Terminal store
    input logic init_done,
    input logic term_req_valid,
    input logic term_req_ready,
    input logic term_rsp_valid,

    // Placement
    input logic       req_valid,
    input logic       req_ready,
    input burst_req_t req,
    input logic       rsp_valid,
    input burst_rsp_t rsp
);

  localparam int unsigned ModcodCycles = RecipW + 4;
  localparam int unsigned SwapBound = CmdDepth * ModcodCycles + 3;
  localparam int unsigned ElapsedW = $clog2(SwapBound + 2);
  localparam int unsigned RowIdxW = $clog2(NumSlots);

  // ---------------------------------------------------------------------------
  // Swap window
  // ---------------------------------------------------------------------------
  logic                swap_open;
  logic                swapped;
  logic                term_open;
  logic                store_wait;
  logic [ElapsedW-1:0] elapsed;

  // Cycles in which the executor waits for the terminal store are not counted.
  assign store_wait = !init_done || (term_req_valid && !term_req_ready)
                   || (term_open && !term_rsp_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_open <= 1'b0;
      swapped   <= 1'b0;
      term_open <= 1'b0;
      elapsed   <= '0;
    end else begin
      if (swap_req) begin
        swap_open <= 1'b1;
        swapped   <= 1'b0;
        elapsed   <= ElapsedW'(!store_wait);
      end else begin
        if (swap_done) begin
          swap_open <= 1'b0;
        end
        if (bank_swap) begin
          swapped <= 1'b1;
        end
        if (swap_open && !store_wait && elapsed != '1) begin
          elapsed <= elapsed + 1'b1;
        end
      end

      if (term_req_valid && term_req_ready && !term_rsp_valid) begin
        term_open <= 1'b1;
      end else if (term_rsp_valid) begin
        term_open <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank swap
  // ---------------------------------------------------------------------------
  a_active_held :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_swap |=> $stable(
      active_bank
  ) && $stable(
      epoch
  ))
  else $error("%m: active bank or epoch changed outside a swap");

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swap |=> epoch == $past(epoch) + 1'b1)
  else $error("%m: epoch %0d after a swap from %0d", epoch, $past(epoch));

  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swap |-> !swapped)
  else $error("%m: second bank swap for one swap request");

  a_shadow_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_swap |=> shadow_bank == active_bank && !commit_pending)
  else $error("%m: shadow differs from the active bank or a commit is pending after a swap");

  a_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |-> !commit_pending)
  else $error("%m: shadow table written while a commit is pending");

  a_swap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) swap_open |-> 32'(elapsed) <= SwapBound)
  else $error("%m: no swap_done %0d cycles after swap_req", elapsed);

  // ---------------------------------------------------------------------------
  // Requests awaiting a response
  // ---------------------------------------------------------------------------
  localparam int unsigned WaitDepth = 4;

  burst_req_t                         waiting   [WaitDepth];
  logic       [$clog2(WaitDepth)-1:0] wait_head;
  logic       [$clog2(WaitDepth)-1:0] wait_tail;
  burst_req_t                         head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_head <= '0;
      wait_tail <= '0;
    end else begin
      if (req_valid && req_ready) begin
        waiting[wait_tail] <= req;
        wait_tail          <= wait_tail + 1'b1;
      end
      if (rsp_valid) begin
        wait_head <= wait_head + 1'b1;
      end
    end
  end

  assign head = waiting[wait_head];

  // ---------------------------------------------------------------------------
  // Terminal spacing
  // ---------------------------------------------------------------------------
  // Units covered by the bursts of each timeline row in the current plan
  logic [NumUnits-1:0] row_units   [NumSlots];
  logic [NumSlots-1:0] row_seeded;
  logic [ RowIdxW-1:0] place_row;
  logic [NumUnits-1:0] burst_units;
  logic [NumUnits-1:0] near_units;
  logic [     UnitW:0] burst_end;
  logic                spaced;

  assign place_row = head.row_new ? RowIdxW'(rsp.row) : RowIdxW'(head.row);
  assign burst_end = {1'b0, rsp.start} + ((UnitW + 1)'(1) << head.burst_class);

  always_comb begin
    for (int unsigned u = 0; u < NumUnits; u++) begin
      burst_units[u] = (u >= 32'(rsp.start)) && (u < 32'(burst_end));
      near_units[u]  = (u + 1 >= 32'(rsp.start)) && (u <= 32'(burst_end));
    end
  end

  assign spaced = head.row_new ? !(head.seed_unit0 && rsp.start == '0)
                : ((near_units & row_units[place_row]) == '0)
                  && !(row_seeded[place_row] && rsp.start == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_seeded <= '0;
    end else if (rsp_valid && rsp.fit) begin
      if (head.row_new) begin
        row_units[place_row]  <= burst_units;
        row_seeded[place_row] <= head.seed_unit0;
      end else begin
        row_units[place_row] <= row_units[place_row] | burst_units;
      end
    end
  end

  a_row_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.fit |-> spaced)
  else
    $error(
        "%m: burst at unit %0d in row %0d is not a unit away from the row's bursts",
        rsp.start,
        place_row
    );

endmodule
