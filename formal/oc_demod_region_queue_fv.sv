// =============================================================================
// oc_demod_region_queue_fv.sv : UW region queue order and progress harness
// =============================================================================

module oc_demod_region_queue_fv
  import oc_demod_pkg::*;
#(
    parameter int unsigned NumCarriers = 4
) (
    input logic clk,

    // Regions whose last beat is stored
    input logic                push,
    input logic [CarrierW-1:0] push_carrier,
    input logic [  ClassW-1:0] push_class,

    // UW engine
    input logic out_ready,

    // Tracked carrier, held from the first cycle on
    input logic [CarrierW-1:0] tracked_in
);

  localparam int unsigned IndexW = $clog2(NumCarriers);
  localparam int unsigned Lists = 2 ** ClassW;

  // A region waits for every other carrier at most twice, once queued ahead
  // of it or presented and once more pushed while it waits.
  localparam int unsigned WaitBound = 2 * NumCarriers - 1;
  localparam int unsigned TallyW = $clog2(WaitBound + 2);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [TallyW-1:0] tally_t;

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                pop;
  index_t              pop_carrier;
  logic   [ClassW-1:0] pop_class;
  logic                out_valid;
  index_t              push_index;

  assign push_index = index_t'(push_carrier);

  oc_demod_region_queue #(
      .NumCarriers(NumCarriers)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_carrier(push_index),
      .push_class  (push_class),
      .pop         (pop),
      .pop_carrier (pop_carrier),
      .pop_class   (pop_class),
      .out_valid   (out_valid),
      .out_ready   (out_ready)
  );

  // ---------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------
  // queued and older hold the regions in the lists and their push order.
  // presented is the carrier of the region in the output register.
  logic   [NumCarriers-1:0] queued;
  logic   [     ClassW-1:0] class_of  [NumCarriers];
  logic   [NumCarriers-1:0] older     [NumCarriers];
  index_t                   presented;
  logic                     take;

  assign take = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      older  <= '{default: '0};
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (pop && pop_carrier == index_t'(c)) begin
          queued[c] <= 1'b0;
          older[c]  <= '0;
        end
        if (pop) begin
          older[c][pop_carrier] <= 1'b0;
        end
      end
      if (push) begin
        queued[push_index]   <= 1'b1;
        class_of[push_index] <= push_class;
        older[push_index]    <= '0;
        for (int c = 0; c < NumCarriers; c++) begin
          if (queued[c] && !(pop && pop_carrier == index_t'(c))) begin
            older[c][push_index] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      presented <= pop_carrier;
    end
  end

  // The region to serve: none of a faster class queued, none older in its own
  logic [NumCarriers-1:0] first;

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      first[c] = queued[c];
      for (int d = 0; d < NumCarriers; d++) begin
        if (queued[d] && (class_of[d] < class_of[c] ||
                          (class_of[d] == class_of[c] && older[d][c]))) begin
          first[c] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A carrier has one region out at a time, so it is pushed only when it is
  // neither queued nor presented. Every other carrier is pushed at most once
  // while the tracked region waits. A cut can break this at full size, and
  // such a wait is left to the simulation checker.
  index_t                   tracked;
  index_t                   tracked_q;
  logic                     waiting;
  logic   [NumCarriers-1:0] pushed_since;

  assign tracked = index_t'(tracked_in);

  always_ff @(posedge clk) begin
    tracked_q <= tracked;
  end

  always_comb begin
    if (rst_n) begin
      m_tracked_held : assume (tracked == tracked_q);
      m_push_carrier : assume (!push || 32'(push_carrier) < NumCarriers);
      m_push_new :
      assume (!push || !(queued[push_index] || (out_valid && presented == push_index)));
      m_push_once : assume (!(push && waiting && pushed_since[push_index]));
    end
  end

`ifdef OC_FV_COVER
  // The cover task steers the other carriers into the fast class and holds
  // the engine until the tracked region is pushed, which only narrows the
  // traces it searches.
  always_comb begin
    if (rst_n) begin
      m_cover_class : assume (!push || push_class == ((push_index == tracked) ? 3'd1 : 3'd0));
      m_cover_ready : assume (out_ready == waiting);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Tracked region
  // ---------------------------------------------------------------------------
  // waiting runs from the push of the tracked carrier to its take by the
  // engine. ready_count counts the engine-ready cycles after the push.
  tally_t ready_count;
  logic   tracked_push;
  logic   tracked_take;

  assign tracked_push = push && push_index == tracked;
  assign tracked_take = take && presented == tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting      <= 1'b0;
      ready_count  <= '0;
      pushed_since <= '0;
    end else if (tracked_push) begin
      waiting      <= 1'b1;
      ready_count  <= '0;
      pushed_since <= '0;
    end else if (waiting) begin
      if (tracked_take) begin
        waiting <= 1'b0;
      end
      if (out_ready && ready_count != '1) begin
        ready_count <= ready_count + 1'b1;
      end
      if (push) begin
        pushed_since[push_index] <= 1'b1;
      end
    end
  end

  // Regions that can still be served ahead of the tracked one: those queued
  // ahead of it or presented, and those of carriers that may still be pushed
  // once while it waits.
  logic   [NumCarriers-1:0] ahead;
  logic   [NumCarriers-1:0] behind;
  tally_t                   rank;

  always_comb begin
    rank = '0;
    for (int c = 0; c < NumCarriers; c++) begin
      ahead[c] = queued[c] && (class_of[c] < class_of[tracked] ||
                               (class_of[c] == class_of[tracked] && older[c][tracked]));
      behind[c] = queued[c] && !ahead[c];
      if (index_t'(c) != tracked) begin
        rank = rank + tally_t'(ahead[c]) + tally_t'(out_valid && presented == index_t'(c)) +
            tally_t'(!pushed_since[c] && !behind[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Class order and service
      a_pop_order : assert (!pop || (first[pop_carrier] && class_of[pop_carrier] == pop_class));
      a_served : assert (pop == ((queued != '0) && (!out_valid || out_ready)));

      // Progress of the tracked region
      a_wait_bound : assert (!waiting || 32'(ready_count) < WaitBound);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // The lists hold exactly the queued regions in push order.
  for (genvar k = 0; k < Lists; k++) begin : g_list
    logic                     any_here;
    logic   [NumCarriers-1:0] in_list;
    index_t                   head;
    index_t                   tail;

    assign head = u_queue.list_head[k];
    assign tail = u_queue.list_tail[k];

    always_comb begin
      any_here = 1'b0;
      for (int c = 0; c < NumCarriers; c++) begin
        in_list[c] = queued[c] && (class_of[c] == ClassW'(k));
        any_here |= in_list[c];
      end
    end

    always_comb begin
      if (rst_n) begin
        l_any : assert (u_queue.list_any[k] == any_here);
        l_head :
        assert (!any_here || (in_list[head] &&
                              ((in_list & older[head]) | (NumCarriers'(1) << head)) == in_list));
        l_tail : assert (!any_here || (in_list[tail] && (in_list & older[tail]) == '0));
      end
    end
  end

  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    index_t next;
    logic   next_ok;

    assign next = u_queue.next_carrier[c];

    always_comb begin
      next_ok = queued[next] && class_of[next] == class_of[c] && older[c][next];
      for (int d = 0; d < NumCarriers; d++) begin
        if (queued[d] && class_of[d] == class_of[c] && older[c][d] && older[d][next]) begin
          next_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        l_next : assert (!queued[c] || u_queue.list_tail[class_of[c]] == index_t'(c) || next_ok);
        l_older_queued : assert (older[c] == (older[c] & queued) && !older[c][c]);
        l_not_older : assert (queued[c] || older[c] == '0);
      end
    end

    for (genvar d = 0; d < NumCarriers; d++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          l_older_total :
          assert (!(queued[c] && queued[d] && c != d) || (older[c][d] != older[d][c]));
        end
      end

      for (genvar e = 0; e < NumCarriers; e++) begin : g_third
        always_comb begin
          if (rst_n) begin
            l_transitive : assert (!(older[c][d] && older[d][e]) || older[c][e]);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      l_rank : assert (!waiting || 32'(ready_count) + 32'(rank) < WaitBound);
      l_tracked_out : assert (!waiting || queued[tracked] || (out_valid && presented == tracked));
      l_presented_out : assert (!out_valid || !queued[presented]);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_wait_bound : cover (tracked_take && 32'(ready_count) == WaitBound - 1);
      c_overtaken :
      cover (pop && pop_carrier != tracked && waiting && queued[tracked] &&
                           older[tracked][pop_carrier]);
    end
  end

endmodule
