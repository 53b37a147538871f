// =============================================================================
// oc_place_fv.sv : placer exclusivity proof harness
// =============================================================================

module oc_place_fv
  import oc_pkg::*;
#(
    parameter int unsigned Carriers = 4,
    parameter int unsigned Units    = 16,
    parameter int unsigned Rows     = 4,
    parameter int unsigned Classes  = 3
) (
    input logic clk,

    // Plan start and tables
    input logic                     compute,
    input logic                     bank,
    input sf_t                      target,
    input logic   [NumCarriers-1:0] carrier_enable,
    input class_t [NumCarriers-1:0] carrier_class,

    // Burst requests
    input logic       req_valid,
    input burst_req_t req
);

  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned SlotIdxW = $clog2(Units);
  localparam int unsigned MaxSlots = Carriers * Units;
  localparam int unsigned WaitDepth = 4;
  localparam int unsigned WaitIdxW = $clog2(WaitDepth);

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  oc_burst_if burst ();
  oc_planwr_if planwr ();
  oc_plan_ctrl_if plan ();
  oc_tables_if tables ();

  assign burst.req_valid       = req_valid;
  assign burst.req             = req;
  assign plan.compute          = compute;
  assign plan.bank             = bank;
  assign plan.target           = target;
  assign plan.abort            = 1'b0;
  assign tables.carrier_enable = carrier_enable;
  assign tables.carrier_class  = carrier_class;
  assign tables.epoch          = '0;

  oc_place #(
      .Carriers(Carriers),
      .Units   (Units),
      .Rows    (Rows),
      .Classes (Classes)
  ) u_place (
      .clk   (clk),
      .rst_n (rst_n),
      .burst (burst),
      .planwr(planwr),
      .plan  (plan),
      .tables(tables)
  );

  // ---------------------------------------------------------------------------
  // Requests awaiting a response
  // ---------------------------------------------------------------------------
  logic                      accept;
  burst_req_t                waiting    [WaitDepth];
  logic       [WaitIdxW-1:0] wait_head;
  logic       [WaitIdxW-1:0] wait_tail;
  logic       [  WaitIdxW:0] wait_count;
  burst_req_t                head;
  logic                      fit;
  logic                      last_valid;
  logic                      last_ready;
  burst_req_t                last_req;

  assign accept = req_valid && burst.req_ready;
  assign head   = waiting[wait_head];
  assign fit    = burst.rsp_valid && burst.rsp.fit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_head  <= '0;
      wait_tail  <= '0;
      wait_count <= '0;
    end else begin
      if (accept) begin
        waiting[wait_tail] <= req;
        wait_tail          <= wait_tail + 1'b1;
      end
      if (burst.rsp_valid) begin
        wait_head <= wait_head + 1'b1;
      end
      wait_count <= wait_count + (WaitIdxW + 1)'(accept) - (WaitIdxW + 1)'(burst.rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_ready <= 1'b0;
    end else begin
      last_valid <= req_valid;
      last_ready <= burst.req_ready;
    end
    last_req <= req;
  end

  // ---------------------------------------------------------------------------
  // Rows of this plan
  // ---------------------------------------------------------------------------
  logic [  RowIdxW:0] rows_given;
  logic [   Rows-1:0] row_given;
  logic [   Rows-1:0] row_usable;
  logic [RowIdxW-1:0] place_row;

  assign place_row  = head.row_new ? RowIdxW'(burst.rsp.row) : RowIdxW'(head.row);
  assign row_usable = row_given | ((fit && head.row_new) ? Rows'(1) << place_row : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || compute) begin
      rows_given <= '0;
      row_given  <= '0;
    end else if (fit && head.row_new) begin
      rows_given           <= rows_given + 1'b1;
      row_given[place_row] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic [Carriers-1:0] class_legal;

  always_comb begin
    for (int unsigned c = 0; c < Carriers; c++) begin
      class_legal[c] = !carrier_enable[c] || 32'(carrier_class[c]) < Classes;
    end
  end

  always_comb begin
    if (rst_n) begin
      m_req_held : assume (!last_valid || last_ready || (req_valid && req == last_req));
      m_compute_idle : assume (!compute || (wait_count == '0 && !req_valid));
      m_target_range : assume (!req_valid || 32'(req.target) < Units);
      m_row_range : assume (!req_valid || req.row_new || 32'(req.row) < Rows);
      m_row_known : assume (!req_valid || req.row_new || row_usable[RowIdxW'(req.row)]);
      // A plan places at most Rows terminals, as the full size has a row for
      // every slot.
      m_row_room : assume (!req_valid || !req.row_new || 32'(rows_given) + 32'(wait_count) < Rows);
      m_class_range : assume (class_legal == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Plan slots
  // ---------------------------------------------------------------------------
  logic        [MaxSlots-1:0] slot_written;
  slot_t       [Carriers-1:0] base;
  slot_count_t                slots_total;

  always_comb begin
    slot_count_t sum;
    sum = '0;
    for (int unsigned c = 0; c < Carriers; c++) begin
      base[c] = slot_t'(sum);
      if (planwr.carrier_enable[c]) begin
        sum += slot_count_t'(Units >> planwr.carrier_class[c]);
      end
    end
    slots_total = sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || planwr.begin_plan) begin
      slot_written <= '0;
    end else if (planwr.wr_valid && 32'(planwr.wr_slot) < MaxSlots) begin
      slot_written[planwr.wr_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Terminal timelines
  // ---------------------------------------------------------------------------
  logic [Units-1:0] row_units   [Rows];
  logic [ Rows-1:0] row_seeded;
  logic [Units-1:0] burst_units;
  logic [Units-1:0] near_units;
  logic [  UnitW:0] burst_end;
  logic             spaced;

  assign burst_end = {1'b0, burst.rsp.start} + ((UnitW + 1)'(1) << head.burst_class);

  always_comb begin
    for (int unsigned u = 0; u < Units; u++) begin
      burst_units[u] = (u >= 32'(burst.rsp.start)) && (u < 32'(burst_end));
      near_units[u]  = (u + 1 >= 32'(burst.rsp.start)) && (u <= 32'(burst_end));
    end
  end

  assign spaced = head.row_new ? !(head.seed_unit0 && burst.rsp.start == '0)
                : ((near_units & row_units[place_row]) == '0)
                  && !(row_seeded[place_row] && burst.rsp.start == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_seeded <= '0;
    end else if (fit) begin
      if (head.row_new) begin
        row_units[place_row]  <= burst_units;
        row_seeded[place_row] <= head.seed_unit0;
      end else begin
        row_units[place_row] <= row_units[place_row] | burst_units;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exclusivity
  // ---------------------------------------------------------------------------
  logic [UnitW:0] span;

  assign span = (UnitW + 1)'(1) << head.burst_class;

  always_comb begin
    if (rst_n) begin
      a_slot_once :
      assert (!planwr.wr_valid || (32'(planwr.wr_slot) < 32'(slots_total)
                                                 && !slot_written[planwr.wr_slot]));
      a_slot_index :
      assert (!planwr.wr_valid || (32'(planwr.wr_entry.carrier) < Carriers
                             && planwr.wr_slot == base[planwr.wr_entry.carrier]
                             + slot_t'(planwr.wr_entry.start >> planwr.wr_entry.burst_class)));
      a_grid :
      assert (!fit || (({1'b0, burst.rsp.start} & (span - 1'b1)) == '0
                                && 32'({1'b0, burst.rsp.start} + span) <= Units));
      a_carrier :
      assert (!fit || (32'(burst.rsp.carrier) < Carriers
                                   && planwr.carrier_enable[burst.rsp.carrier]
                                   && planwr.carrier_class[burst.rsp.carrier]
                                      == head.burst_class));
      a_row_spacing : assert (!fit || spaced);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  // These invariants make the properties inductive and are proved with them.
  // Slots taken in this plan, by carrier and slot on the carrier's own grid
  logic [Carriers-1:0][Units-1:0] taken;
  logic [SlotIdxW-1:0]            fit_slot;

  assign fit_slot = SlotIdxW'(burst.rsp.start >> head.burst_class);

  always_ff @(posedge clk) begin
    if (!rst_n || compute) begin
      taken <= '0;
    end else if (fit) begin
      taken[burst.rsp.carrier][fit_slot] <= 1'b1;
    end
  end

  logic                                     ready;
  logic        [ Classes-1:0][Carriers-1:0] class_match;
  logic        [Carriers-1:0]               base_match;
  logic        [Carriers-1:0]               partial_match;
  logic        [Carriers-1:0][   Units-1:0] occupied_match;
  logic        [Carriers-1:0][   Units-1:0] written_match;
  logic        [ Classes-1:0][   Units-1:0] free_match;
  logic        [    Rows-1:0]               row_match;
  logic        [   Units-1:0]               row_view       [Rows];
  logic                                     in_flight;
  slot_count_t                              partial_sum;

  assign ready = u_place.setup_ready;

  always_comb begin
    partial_sum = '0;
    for (int unsigned c = 0; c < Carriers; c++) begin
      if (c < 32'(u_place.u_setup.carrier) && planwr.carrier_enable[c]) begin
        partial_sum += slot_count_t'(Units >> planwr.carrier_class[c]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Carriers; c++) begin
      for (int unsigned k = 0; k < Classes; k++) begin
        class_match[k][c] = u_place.class_carriers[k][c]
            == (planwr.carrier_enable[c] && 32'(planwr.carrier_class[c]) == k);
      end
      base_match[c] = u_place.base[c] == base[c];
      partial_match[c] = c >= 32'(u_place.u_setup.carrier) || base_match[c];
      for (int unsigned j = 0; j < Units; j++) begin
        occupied_match[c][j] = (u_place.u_occ.written[j] && u_place.u_occ.occupied[j][c])
            == taken[c][j];
        written_match[c][j] = !taken[c][j]
            || (planwr.carrier_enable[c] && j < 32'(Units >> planwr.carrier_class[c]));
      end
    end

    for (int unsigned k = 0; k < Classes; k++) begin
      for (int unsigned j = 0; j < Units; j++) begin
        logic any_free;
        any_free = 1'b0;
        for (int unsigned c = 0; c < Carriers; c++) begin
          any_free |= u_place.class_carriers[k][c] && !taken[c][j];
        end
        free_match[k][j] = u_place.u_occ.free[k][j] == (j < (Units >> k) && any_free);
      end
    end

    for (int unsigned r = 0; r < Rows; r++) begin
      if (u_place.u_timeline.mark && 32'(u_place.u_timeline.mark_row) == r) begin
        row_view[r] = u_place.u_timeline.mark_data;
      end else if (u_place.u_timeline.pending && 32'(u_place.u_timeline.pending_row) == r) begin
        row_view[r] = u_place.u_timeline.pending_data;
      end else begin
        row_view[r] = u_place.u_timeline.u_rows.g_array.storage[r];
      end
      row_match[r] = r >= 32'(rows_given) || row_view[r] == (row_units[r] | (row_units[r] << 1)
          | (row_units[r] >> 1) | Units'(row_seeded[r]));
    end
  end

  // Slots the plan buffer has seen written, as the taken slots imply
  logic [MaxSlots-1:0] slots_implied;

  always_comb begin
    slots_implied = '0;
    for (int unsigned c = 0; c < Carriers; c++) begin
      for (int unsigned j = 0; j < Units; j++) begin
        if (taken[c][j] && !(planwr.wr_valid && 32'(planwr.wr_entry.carrier) == c
                             && 32'(planwr.wr_entry.start >> planwr.wr_entry.burst_class) == j)
            && 32'(base[c]) + j < MaxSlots) begin
          slots_implied[32'(base[c])+j] = 1'b1;
        end
      end
    end
  end

  assign in_flight = u_place.stage0 || u_place.stage1 || u_place.stage2 || u_place.stage3
                   || u_place.stage4;

  always_comb begin
    if (rst_n) begin
      l_classes : assert (class_match == '1);
      l_bases : assert (!ready || base_match == '1);
      l_partial :
      assert (!u_place.clear || (u_place.u_setup.sum == partial_sum && partial_match == '1));
      l_setup_idle : assert (ready || (!in_flight && wait_count == '0));
      l_setup_clear :
      assert (!u_place.clear || (taken == '0 && rows_given == '0
                                                 && (planwr.begin_plan || slot_written == '0)));
      l_occupied : assert (!ready || occupied_match == '1);
      l_grid : assert (written_match == '1);
      l_free : assert (!ready || free_match == '1);
      l_rows : assert (!ready || row_match == '1);
      l_slots : assert (!ready || slot_written == slots_implied);
      l_row_next : assert (!ready || u_place.next_row == RowIdxW'(rows_given));
      l_row_given : assert (row_given == Rows'((1 << rows_given) - 1));
      l_row_bound : assert (32'(rows_given) <= Rows);
      l_waiting :
      assert (32'(wait_count) == 32'(u_place.stage0) + 32'(u_place.stage1)
                          + 32'(u_place.stage2) + 32'(u_place.stage3) + 32'(u_place.stage4));
      l_one_stage : assert (wait_count <= 1);
      l_ring : assert (wait_tail - wait_head == WaitIdxW'(wait_count));
      l_request : assert (wait_count == '0 || u_place.request == waiting[wait_tail-1'b1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic tight;

  assign tight = fit && !head.row_new && burst.rsp.start >= 2
              && row_units[place_row][SlotIdxW'(burst.rsp.start - 2'd2)];

  always_comb begin
    if (rst_n) begin
      c_fit : cover (fit);
      c_second_burst : cover (fit && !head.row_new);
      c_tight : cover (tight);
      c_back_to_back : cover (accept && burst.rsp_valid);
      c_no_fit : cover (burst.rsp_valid && !burst.rsp.fit);
    end
  end

  if (Units > 32) begin : g_groups
    always_comb begin
      if (rst_n) begin
        c_second_group : cover (fit && 32'(burst.rsp.start) >= 32);
      end
    end
  end

endmodule
