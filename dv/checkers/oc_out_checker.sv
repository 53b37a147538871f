// =============================================================================
// oc_out_checker.sv : plan writer stream and bank assertions
// =============================================================================

module oc_out_checker
  import oc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    // Streams
    input logic  [   PlanW-1:0] m_plan_tdata,
    input logic                 m_plan_tvalid,
    input logic                 m_plan_tready,
    input logic                 m_plan_tlast,
    input logic  [   ListW-1:0] m_list_tdata,
    input logic  [CarrierW-1:0] m_list_tdest,
    input logic                 m_list_tvalid,
    input logic                 m_list_tready,
    input logic                 m_list_tlast,
    // Plan writes
    input logic                 begin_plan,
    input logic                 write_bank,
    input logic                 wr_valid,
    input slot_t                wr_slot,
    // Plan control
    input logic                 start,
    input logic                 bank,
    input logic                 ready,
    input logic                 ready_bank,
    input logic  [NumBanks-1:0] bank_free,
    // Events
    input logic                 plan_dropped,
    input logic                 vbdc_granted,
    input logic                 vbdc_dropped,
    input logic                 plan_emitted,
    // Decisions for the allocator
    input logic                 decision_parity,
    input logic                 decision_emitted
);

  plan_header_t plan_header;
  list_header_t list_header;
  logic         plan_beat;
  logic         list_beat;

  assign plan_header = m_plan_tdata;
  assign list_header = m_list_tdata;
  assign plan_beat   = m_plan_tvalid && m_plan_tready;
  assign list_beat   = m_list_tvalid && m_list_tready;

  // ---------------------------------------------------------------------------
  // Stream stability
  // ---------------------------------------------------------------------------
  a_plan_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_plan_tvalid && !m_plan_tready |=>
      m_plan_tvalid && $stable(
      m_plan_tdata
  ) && $stable(
      m_plan_tlast
  ))
  else $error("%m: plan beat changed under backpressure");

  a_list_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_list_tvalid && !m_list_tready |=>
      m_list_tvalid && $stable(
      m_list_tdata
  ) && $stable(
      m_list_tdest
  ) && $stable(
      m_list_tlast
  ))
  else $error("%m: list beat changed under backpressure");

  // ---------------------------------------------------------------------------
  // Plan packets
  // ---------------------------------------------------------------------------
  logic        plan_open;
  slot_count_t plan_left;
  sf_t         plan_sf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_open <= 1'b0;
      plan_left <= '0;
      plan_sf   <= '0;
    end else if (plan_beat) begin
      if (!plan_open) begin
        plan_open <= !m_plan_tlast;
        plan_left <= plan_header.records;
        plan_sf   <= plan_header.sf;
      end else begin
        plan_open <= !m_plan_tlast;
        plan_left <= plan_left - 1'b1;
      end
    end
  end

  a_plan_header :
  assert property (@(posedge clk) disable iff (!rst_n) plan_beat && !plan_open |->
      (plan_header.kind == KindHeader) && (m_plan_tlast == (plan_header.records == '0)))
  else $error("%m: plan packet does not open with a header and matching TLAST");

  a_plan_record :
  assert property (@(posedge clk) disable iff (!rst_n) plan_beat && plan_open |->
      (plan_header.kind == KindRecord) && (plan_header.sf == plan_sf) &&
      (m_plan_tlast == (plan_left == SlotCountW'(1))))
  else $error("%m: plan record kind, sf or TLAST wrong");

  // ---------------------------------------------------------------------------
  // Burst lists
  // ---------------------------------------------------------------------------
  logic     list_open;
  unit_t    list_left;
  carrier_t list_carrier;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_open    <= 1'b0;
      list_left    <= '0;
      list_carrier <= '0;
    end else if (list_beat) begin
      list_open <= !m_list_tlast;
      if (!list_open) begin
        list_left    <= list_header.records;
        list_carrier <= m_list_tdest;
      end else begin
        list_left <= list_left - 1'b1;
      end
    end
  end

  a_list_header :
  assert property (@(posedge clk) disable iff (!rst_n) list_beat && !list_open |->
      (list_header.kind == KindHeader) && (m_list_tlast == (list_header.records == '0)))
  else $error("%m: list does not open with a header and matching TLAST");

  a_list_record :
  assert property (@(posedge clk) disable iff (!rst_n) list_beat && list_open |->
      (list_header.kind == KindRecord) && (m_list_tdest == list_carrier) &&
      (m_list_tlast == (list_left == UnitW'(1))))
  else $error("%m: list record kind, TDEST or TLAST wrong");

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  a_start_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> bank_free[bank])
  else $error("%m: plan started on busy bank %0d", $sampled(bank));

  a_ready_filled_bank :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !bank_free[ready_bank])
  else $error("%m: ready for free bank %0d", $sampled(ready_bank));

  logic [NumBanks-1:0] last_free;
  logic                last_start;
  logic                last_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_free <= '1;
    end else begin
      last_free <= bank_free;
    end
    last_start <= start;
    last_bank  <= bank;
  end

  for (genvar index = 0; index < NumBanks; index++) begin : g_bank
    a_taken_at_start :
    assert property (@(posedge clk) disable iff (!rst_n) last_free[index] && !bank_free[index] |->
        last_start && (last_bank == 1'(index)))
    else $error("%m: bank %0d taken without a start", index);
  end

  // ---------------------------------------------------------------------------
  // Slot writes
  // ---------------------------------------------------------------------------
  logic [NumBanks-1:0][NumSlots-1:0] written;
  logic                              fill_bank;
  logic                              target_bank;

  assign target_bank = begin_plan ? write_bank : fill_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written   <= '0;
      fill_bank <= 1'b0;
    end else begin
      if (begin_plan) begin
        fill_bank <= write_bank;
      end
      if (start) begin
        written[bank] <= '0;
      end
      if (wr_valid) begin
        written[target_bank][wr_slot] <= 1'b1;
      end
    end
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !written[target_bank][wr_slot])
  else $error("%m: slot %0d written twice in one plan", $sampled(wr_slot));

  a_begin_on_started_bank :
  assert property (@(posedge clk) disable iff (!rst_n) begin_plan |-> !bank_free[write_bank])
  else $error("%m: begin_plan for free bank %0d", $sampled(write_bank));

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_emit_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(plan_emitted && plan_dropped))
  else $error("%m: plan both emitted and dropped");

  a_vbdc_one_amount :
  assert property (@(posedge clk) disable iff (!rst_n) !(vbdc_granted && vbdc_dropped))
  else $error("%m: granted and dropped VBDC share one amount");

  // The decision reaches the allocator in the cycle of its event
  logic last_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_parity <= 1'b0;
    end else begin
      last_parity <= decision_parity;
    end
  end

  a_decision_toggle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decision_parity != last_parity) == (plan_emitted || plan_dropped))
  else $error("%m: decision parity and plan events disagree");

  a_decision_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_emitted || plan_dropped |-> decision_emitted == plan_emitted)
  else $error("%m: decision for the allocator differs from the plan event");

endmodule
