// =============================================================================
// oc_place_checker.sv : burst placer assertions
// =============================================================================

module oc_place_checker
  import oc_pkg::*;
#(
    parameter  int unsigned Carriers = NumCarriers,
    parameter  int unsigned Units    = NumUnits,
    parameter  int unsigned Rows     = NumSlots,
    localparam int unsigned RowIdxW  = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    // Plan start
    input logic compute,

    // Burst channel
    input logic       req_valid,
    input logic       req_ready,
    input burst_req_t req,
    input logic       rsp_valid,
    input burst_rsp_t rsp,

    // Plan buffer writes
    input logic                     begin_plan,
    input logic   [NumCarriers-1:0] carrier_enable,
    input class_t [NumCarriers-1:0] carrier_class,
    input logic                     wr_valid,
    input slot_t                    wr_slot,
    // The tid, MODCOD, category and byte fields are checked by the testbench.
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t                   wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Timeline store port
    input logic               row_read,
    input logic               row_write,
    input logic [RowIdxW-1:0] row_addr,
    input logic               row_from_ram
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned MaxLatency = 8;
  localparam int unsigned EndW = UnitW + 1;

  logic accept;

  assign accept = req_valid & req_ready;

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else $error("burst request dropped or changed while stalled");

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, req_ready, rsp_valid}
  ))
  else $error("burst channel control unknown");

  a_setup_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) compute |=> !req_ready)
  else $error("placer ready during plan setup");

  // ---------------------------------------------------------------------------
  // Requests awaiting a response
  // ---------------------------------------------------------------------------
  burst_req_t                          queue    [QueueDepth];
  logic       [$clog2(QueueDepth)-1:0] head;
  logic       [$clog2(QueueDepth)-1:0] tail;
  logic       [  $clog2(QueueDepth):0] waiting;
  logic       [                   3:0] head_age;
  // Only the class and row fields of the oldest request are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_req_t                          head_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [                   5:0] span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      waiting  <= '0;
      head_age <= '0;
    end else begin
      if (accept) begin
        queue[tail] <= req;
        tail        <= tail + 1'b1;
      end
      if (rsp_valid) begin
        head <= head + 1'b1;
      end
      waiting <= waiting + ($clog2(QueueDepth) + 1)'(accept) - ($clog2(QueueDepth) + 1)'(rsp_valid);
      if (rsp_valid || waiting == 0) begin
        head_age <= '0;
      end else if (head_age != '1) begin
        head_age <= head_age + 1'b1;
      end
    end
  end

  assign head_req = queue[head];
  assign span     = 6'(1) << head_req.burst_class;

  a_rsp_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> waiting != 0)
  else $error("burst response without a request");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= 2)
  else $error("%0d burst requests in flight", waiting);

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) head_age < 4'(MaxLatency))
  else $error("burst request without a response for %0d cycles", head_age);

  a_compute_idle :
  assert property (@(posedge clk) disable iff (!rst_n) compute |-> waiting == 0 && !accept)
  else $error("plan setup with a burst request in flight");

  // ---------------------------------------------------------------------------
  // Placed burst
  // ---------------------------------------------------------------------------
  a_rsp_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.fit |-> (rsp.start & (unit_t'(span) - 1'b1)) == 0
      && EndW'(rsp.start) + EndW'(span) <= EndW'(Units))
  else $error("burst at unit %0d off the class %0d grid", rsp.start, head_req.burst_class);

  a_rsp_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.fit |-> 32'(rsp.carrier) < Carriers
      && carrier_enable[rsp.carrier] && carrier_class[rsp.carrier] == head_req.burst_class)
  else
    $error(
        "burst on carrier %0d, which is not an enabled class %0d carrier",
        rsp.carrier,
        head_req.burst_class
    );

  a_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.fit |-> rsp.covers_last == (EndW'(rsp.start) + EndW'(span) == EndW'(Units)))
  else $error("covers_last wrong for unit %0d", rsp.start);

  a_rsp_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.fit && !head_req.row_new |-> rsp.row == head_req.row)
  else $error("burst placed in row %0d, request named row %0d", rsp.row, head_req.row);

  // ---------------------------------------------------------------------------
  // Row allocation
  // ---------------------------------------------------------------------------
  logic [RowIdxW:0] rows_given;
  logic [ Rows-1:0] row_given;

  always_ff @(posedge clk) begin
    if (!rst_n || compute) begin
      rows_given <= '0;
      row_given  <= '0;
    end else if (rsp_valid && rsp.fit && head_req.row_new) begin
      rows_given                      <= rows_given + 1'b1;
      row_given[rsp.row[RowIdxW-1:0]] <= 1'b1;
    end
  end

  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.fit && head_req.row_new |-> 32'(rsp.row) == 32'(rows_given))
  else $error("new row %0d handed out, expected %0d", rsp.row, rows_given);

  a_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rows_given) <= Rows)
  else $error("more than %0d timeline rows in one plan", Rows);

  // The row may also come from a response in the same cycle.
  a_req_row_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !req.row_new |-> row_given[req.row[RowIdxW-1:0]]
      || (rsp_valid && rsp.fit && head_req.row_new && rsp.row == req.row))
  else $error("request names row %0d, which this plan has not handed out", req.row);

  // ---------------------------------------------------------------------------
  // Timeline store
  // ---------------------------------------------------------------------------
  logic [   Rows-1:0] row_written;
  logic [RowIdxW-1:0] row_read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || compute) begin
      row_written <= '0;
    end else if (row_write) begin
      row_written[row_addr] <= 1'b1;
    end
    if (row_read) begin
      row_read_addr <= row_addr;
    end
  end

  a_row_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_read && row_write))
  else $error("timeline read and write in one cycle");

  a_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) row_from_ram |-> $past(
      row_read
  ) && row_written[row_read_addr])
  else $error("timeline row %0d read before it was written", row_read_addr);

  // ---------------------------------------------------------------------------
  // Plan entries
  // ---------------------------------------------------------------------------
  logic  [NumSlots-1:0] slot_written;
  slot_t                base         [NumCarriers];

  always_ff @(posedge clk) begin
    if (!rst_n || begin_plan) begin
      slot_written <= '0;
    end else if (wr_valid) begin
      slot_written[wr_slot] <= 1'b1;
    end
  end

  always_comb begin
    slot_count_t sum;
    sum = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      base[c] = slot_t'(sum);
      if (c < Carriers && carrier_enable[c]) begin
        sum += slot_count_t'(Units >> carrier_class[c]);
      end
    end
  end

  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !slot_written[wr_slot])
  else $error("plan slot %0d written twice", wr_slot);

  a_slot_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> 32'(wr_entry.carrier) < Carriers
      && wr_slot == base[wr_entry.carrier] + (slot_t'(wr_entry.start) >> wr_entry.burst_class))
  else
    $error(
        "entry for carrier %0d unit %0d written at slot %0d",
        wr_entry.carrier,
        wr_entry.start,
        wr_slot
    );

endmodule
