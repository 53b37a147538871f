// =============================================================================
// oc_demod_track_select.sv : burst intake, carrier choice and ring reads
// =============================================================================

module oc_demod_track_select
  import oc_demod_pkg::*;
  import oc_demod_track_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
           oc_demod_estimate_if.pipeline                estimate,
           oc_demod_window_if.pipeline                  window,
           oc_demod_ring_read_if.reader                 ring,
    input  logic                                        cur_valid,
    input  logic                         [  SfTagW-1:0] cur_sf,
    // Beat state read, request stage
    output logic                                        read_valid,
    output logic                         [CarrierW-1:0] read_carrier,
    // Slot to the symbol datapath, one stage after the request
    output logic                                        slot_valid,
    output slot_e                                       slot_kind,
    output logic                         [CarrierW-1:0] slot_carrier,
    output logic                         [   StepW-1:0] slot_step,
    output logic                         [ StatusW-1:0] slot_status,
    output logic                                        slot_take,
    output burst_t                                      slot_burst,
    output estimate_t                                   slot_estimate,
    output logic                                        slot_searched,
    // Pilot loop
    input  logic                                        release_valid,
    input  logic                         [CarrierW-1:0] release_carrier,
    input  logic                                        esn0_valid,
    input  logic                         [CarrierW-1:0] esn0_carrier
);

  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = Carriers / GroupSize;
  localparam int unsigned Levels = $clog2(Groups);
  localparam int unsigned PairW = CarrierW - 1;
  localparam int unsigned BackoffW = 3;
  localparam int unsigned EndDepth = 2;

  typedef logic [CarrierW-1:0] carrier_t;
  typedef logic [CountW-1:0] count_t;

  // ===========================================================================
  // Carrier context
  // ===========================================================================
  carrier_state_e                 state_q       [Carriers];
  logic           [    StepW-1:0] step_q        [Carriers];
  count_t                         tail_q        [Carriers];
  logic           [   SfTagW-1:0] sf_q          [Carriers];
  logic           [ Carriers-1:0] held_q;
  logic           [ Carriers-1:0] esn0_wait_q;
  count_t                         end_count_q   [Carriers] [EndDepth];
  logic           [  StatusW-1:0] end_status_q  [Carriers] [EndDepth];
  logic           [          1:0] end_fill_q    [Carriers];

  // ===========================================================================
  // Candidates
  // ===========================================================================
  logic           [ Carriers-1:0] head_valid;
  logic           [ Carriers-1:0] before_end;
  logic           [ Carriers-1:0] steps_done;
  logic           [ Carriers-1:0] behind;
  logic           [ Carriers-1:0] step_ready;
  logic           [ Carriers-1:0] trailer_ready;
  logic           [ Carriers-1:0] take_ready;
  logic           [FullnessW-1:0] fullness      [Carriers];

  logic           [ Carriers-1:0] step_a;
  logic           [ Carriers-1:0] trailer_a;
  logic           [ Carriers-1:0] control_a;
  logic           [FullnessW-1:0] fullness_a    [Carriers];

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      count_t       waiting;
      logic   [7:0] lag;
      logic         free;

      waiting = window.stored[c] - tail_q[c];
      head_valid[c] = end_fill_q[c] != 2'd0;
      before_end[c] = count_ahead(end_count_q[c][0], tail_q[c]);
      steps_done[c] = step_q[c] == StepW'(EndStep);
      lag = cur_sf - sf_q[c];
      behind[c] = cur_valid && (lag >= 8'd2) && !lag[7];
      free = (state_q[c] == CarrierRun) && !held_q[c];

      trailer_ready[c] = free && !esn0_wait_q[c] &&
                         (behind[c] || (head_valid[c] && (steps_done[c] || !before_end[c])));
      step_ready[c] = free && !steps_done[c] && !behind[c] &&
          count_ahead(window.stored[c], tail_q[c]) && (!head_valid[c] || before_end[c]);
      take_ready[c] = (state_q[c] == CarrierIdle) && estimate.ready[c];
      fullness[c] = (waiting > count_t'(2 ** FullnessW - 1)) ? '1 : FullnessW'(waiting);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_a    <= '0;
      trailer_a <= '0;
      control_a <= '0;
    end else begin
      step_a    <= step_ready;
      trailer_a <= trailer_ready;
      control_a <= trailer_ready | take_ready;
    end
  end

  // The order within each group of sixteen carriers is worked out here, a
  // cycle ahead of the pick: beats_a[c][j] is set when carrier c is fuller
  // than member j of its group, or as full and below it.
  logic [GroupSize-1:0] beats_a[Carriers];

  always_ff @(posedge clk) begin
    fullness_a <= fullness;
    for (int c = 0; c < Carriers; c++) begin
      for (int j = 0; j < GroupSize; j++) begin
        int other;
        other = (c / GroupSize) * GroupSize + j;
        if (other < c) begin
          beats_a[c][j] <= fullness[c] > fullness[other];
        end else begin
          beats_a[c][j] <= fullness[c] >= fullness[other];
        end
      end
    end
  end

  // ===========================================================================
  // Pick
  // ===========================================================================
  // A carrier picked in the last two cycles is left out, because its context
  // updates land one or two cycles after the pick and its candidate bits
  // above are one cycle old.
  logic     [Carriers-1:0] recent_q       [2];
  logic     [BackoffW-1:0] backoff_q;
  logic     [Carriers-1:0] blocked_q;
  logic     [Carriers-1:0] step_open;
  logic     [Carriers-1:0] control_open;

  logic     [         1:0] take_phase_q;
  logic                    take_next;
  carrier_t                take_carrier_q;

  always_comb begin
    step_open    = step_a & ~recent_q[0] & ~recent_q[1] & ~blocked_q;
    control_open = control_a & ~recent_q[0] & ~recent_q[1];
  end

  // Fullest ring first, lowest carrier on a tie: the winner of each group
  // from the order above, then a tree over the groups. The winner is also
  // given one-hot, from the choices along its path.
  logic     [ Carriers-1:0] group_win;
  logic     [   Groups-1:0] node_valid   [Levels+1];
  logic     [FullnessW-1:0] node_fullness[Levels+1] [Groups];
  carrier_t                 node_carrier [Levels+1] [Groups];
  logic     [   Groups-1:0] node_right   [  Levels];
  logic     [ Carriers-1:0] step_grant;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      group_win[c] = step_open[c];
      for (int j = 0; j < GroupSize; j++) begin
        if ((c / GroupSize) * GroupSize + j != c) begin
          group_win[c] = group_win[c] && (!step_open[(c/GroupSize)*GroupSize+j] || beats_a[c][j]);
        end
      end
    end
  end

  always_comb begin
    for (int level = 0; level <= Levels; level++) begin
      node_valid[level] = '0;
      for (int g = 0; g < Groups; g++) begin
        node_fullness[level][g] = '0;
        node_carrier[level][g]  = '0;
      end
    end
    for (int level = 0; level < Levels; level++) begin
      node_right[level] = '0;
    end
    for (int c = 0; c < Carriers; c++) begin
      if (group_win[c]) begin
        node_valid[0][c/GroupSize]    = 1'b1;
        node_fullness[0][c/GroupSize] = node_fullness[0][c/GroupSize] | fullness_a[c];
        node_carrier[0][c/GroupSize]  = node_carrier[0][c/GroupSize] | carrier_t'(c);
      end
    end
    for (int level = 0; level < Levels; level++) begin
      for (int n = 0; n < (Groups >> (level + 1)); n++) begin
        logic take_right;
        take_right = node_valid[level][2*n+1] &&
                     (!node_valid[level][2*n] ||
                      node_fullness[level][2*n+1] > node_fullness[level][2*n]);
        node_right[level][n] = take_right;
        node_valid[level+1][n] = node_valid[level][2*n] || node_valid[level][2*n+1];
        node_fullness[level+1][n] = take_right ? node_fullness[level][2*n+1]
                                               : node_fullness[level][2*n];
        node_carrier[level+1][n]  = take_right ? node_carrier[level][2*n+1]
                                               : node_carrier[level][2*n];
      end
    end
    for (int c = 0; c < Carriers; c++) begin
      int group;
      group = c / GroupSize;
      step_grant[c] = group_win[c];
      for (int level = 0; level < Levels; level++) begin
        step_grant[c] = step_grant[c] && (node_right[level][group>>(level+1)] == group[level]);
      end
    end
  end

  // Control picks go to the lowest carrier, found by a prefix of ORs
  logic                    control_any;
  carrier_t                control_carrier;
  logic     [Carriers-1:0] control_first;
  logic     [Carriers-1:0] trailer_pick;

  always_comb begin
    logic [Carriers-1:0] below;
    below = control_open;
    for (int distance = 1; distance < Carriers; distance = distance * 2) begin
      below = below | (below << distance);
    end
    control_any     = control_open != '0;
    control_first   = control_open & ~(below << 1);
    control_carrier = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (control_first[c]) begin
        control_carrier = control_carrier | carrier_t'(c);
      end
    end
  end

  // The trailer pick is kept one-hot beside the encoded carrier, so that the
  // window-end pops and context updates do not wait for the encoder or the
  // fullness tree.
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      trailer_pick[c] = (take_phase_q == 2'd0) && control_first[c] && trailer_a[c];
    end
  end

  // Pick of this cycle
  logic                   pick_valid;
  slot_e                  pick_kind;
  carrier_t               pick_carrier;
  logic                   pick_take;
  logic     [StatusW-1:0] pick_status;

  always_comb begin
    pick_valid   = 1'b0;
    pick_kind    = SlotStep;
    pick_carrier = node_carrier[Levels][0];
    pick_take    = 1'b0;
    take_next    = 1'b0;
    if (take_phase_q != 2'd0) begin
      pick_valid   = 1'b1;
      pick_kind    = (take_phase_q == 2'd1) ? SlotEstimate : SlotTrailer;
      pick_carrier = take_carrier_q;
      pick_take    = 1'b1;
    end else if (control_any) begin
      pick_valid   = 1'b1;
      pick_carrier = control_carrier;
      if (trailer_a[control_carrier]) begin
        pick_kind = SlotTrailer;
      end else begin
        pick_kind = SlotHeader;
        pick_take = 1'b1;
        take_next = 1'b1;
      end
    end else if (node_valid[Levels][0]) begin
      pick_valid = 1'b1;
    end
  end

  // Status of a trailer pick. A step pick carries no status, so the fullness
  // tree is left out of this path.
  logic     [StatusW-1:0] end_status     [Carriers];
  carrier_t               status_carrier;

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      end_status[c] = StatusGap;
      if (head_valid[c] && (steps_done[c] || !before_end[c])) begin
        end_status[c] = end_status_q[c][0];
      end
    end
  end

  assign status_carrier = (take_phase_q != 2'd0) ? take_carrier_q : control_carrier;
  assign pick_status    = end_status[status_carrier];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_phase_q <= '0;
      recent_q     <= '{default: '0};
    end else begin
      if (take_next) begin
        take_phase_q <= 2'd1;
      end else if (take_phase_q != 2'd0) begin
        take_phase_q <= (take_phase_q == 2'd2) ? 2'd0 : take_phase_q + 2'd1;
      end
      if (take_phase_q != 2'd0) begin
        recent_q[0] <= Carriers'(1) << take_carrier_q;
      end else if (control_any) begin
        recent_q[0] <= control_first;
      end else begin
        recent_q[0] <= step_grant;
      end
      recent_q[1] <= recent_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (take_next) begin
      take_carrier_q <= control_carrier;
    end
  end

  // ===========================================================================
  // Request stage
  // ===========================================================================
  logic                   request_valid_q;
  slot_e                  request_kind_q;
  carrier_t               request_carrier_q;
  logic     [  StepW-1:0] request_step;
  count_t                 request_tail;
  logic     [StatusW-1:0] request_status_q;
  logic                   request_take_q;
  logic                   accept;
  logic                   refuse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    request_kind_q    <= pick_kind;
    request_carrier_q <= pick_carrier;
    request_status_q  <= pick_status;
    request_take_q    <= pick_take;
  end

  // The picked carrier's context is read here, a cycle after the pick, to keep
  // the wide multiplexers out of the pick stage. Nothing writes it in between.
  assign request_step        = step_q[request_carrier_q];
  assign request_tail        = tail_q[request_carrier_q];

  assign ring.valid          = request_valid_q && (request_kind_q == SlotStep);
  assign ring.carrier        = request_carrier_q;
  assign ring.addr           = request_tail[RingAddrW-1:0];
  assign accept              = ring.valid && ring.ready;
  assign refuse              = ring.valid && !ring.ready;

  assign read_valid          = request_valid_q && !request_take_q;
  assign read_carrier        = request_carrier_q;

  assign estimate.rd_carrier = request_carrier_q;

  // Leave the refused pair alone for a few cycles, as the UW engine holds it
  // for a whole region. blocked_q marks the pair's carriers while the count
  // runs, decoded ahead of the pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backoff_q <= '0;
      blocked_q <= '0;
    end else if (refuse) begin
      backoff_q <= '1;
      for (int c = 0; c < Carriers; c++) begin
        blocked_q[c] <= PairW'(c >> 1) == request_carrier_q[CarrierW-1:1];
      end
    end else if (backoff_q != '0) begin
      backoff_q <= backoff_q - BackoffW'(1);
      if (backoff_q == BackoffW'(1)) begin
        blocked_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Slot stage
  // ===========================================================================
  logic                    slot_valid_q;
  slot_e                   slot_kind_q;
  carrier_t                slot_carrier_q;
  logic      [  StepW-1:0] slot_step_q;
  logic      [StatusW-1:0] slot_status_q;
  logic                    slot_take_q;
  burst_t                  take_burst_q;
  estimate_t               take_estimate_q;
  logic                    take_searched_q;
  logic                    take_now;
  logic                    take_detected;
  burst_t                  take_burst;
  count_t                  take_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= request_valid_q && ((request_kind_q != SlotStep) || ring.ready);
    end
  end

  always_ff @(posedge clk) begin
    slot_kind_q    <= request_kind_q;
    slot_carrier_q <= request_carrier_q;
    slot_step_q    <= request_step;
    slot_status_q  <= request_status_q;
    slot_take_q    <= request_take_q;
  end

  assign take_now      = slot_valid_q && (slot_kind_q == SlotHeader);
  assign take_detected = estimate.rd_searched && estimate.rd_estimate.detected;

  always_comb begin
    take_burst = estimate.rd_burst;
    if (take_detected) begin
      take_burst.status = StatusOk;
    end else if (estimate.rd_searched) begin
      take_burst.status = StatusMissed;
    end
  end

  // First beat read: offset (T0 >> 5) + 63 of the slot, at ring count
  // rd_base + offset - (16 - W)
  assign take_first = estimate.rd_base + count_t'(estimate.rd_estimate.t0[T0W-1:5]) +
                      count_t'(estimate.rd_estimate.window) + count_t'(FirstReadSkew);

  assign estimate.take = take_now;
  assign estimate.take_carrier = slot_carrier_q;

  always_ff @(posedge clk) begin
    if (take_now) begin
      take_burst_q    <= take_burst;
      take_estimate_q <= estimate.rd_estimate;
      take_searched_q <= estimate.rd_searched;
    end
  end

  // A burst without LLRs has its trailer in the third slot of its take
  always_comb begin
    slot_valid    = slot_valid_q;
    slot_kind     = slot_kind_q;
    slot_carrier  = slot_carrier_q;
    slot_step     = slot_step_q;
    slot_status   = slot_status_q;
    slot_take     = slot_take_q;
    slot_burst    = take_burst_q;
    slot_estimate = take_estimate_q;
    slot_searched = take_searched_q;
    if (slot_kind_q == SlotHeader) begin
      slot_burst    = take_burst;
      slot_estimate = estimate.rd_estimate;
      slot_searched = estimate.rd_searched;
    end
    if (slot_take_q && (slot_kind_q == SlotTrailer)) begin
      slot_valid  = slot_valid_q && (take_burst_q.status != StatusOk);
      slot_status = take_burst_q.status;
    end
  end

  // ===========================================================================
  // Context updates
  // ===========================================================================
  logic [Carriers-1:0] end_push;
  logic [Carriers-1:0] end_pop;

  // A trailer takes its window's end when that end is known
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      end_push[c] = window.end_valid && (window.end_carrier == carrier_t'(c));
      end_pop[c]  = head_valid[c] && ((state_q[c] == CarrierDrain) || trailer_pick[c]);
    end
  end

  // Window ends, two deep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_fill_q <= '{default: '0};
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        end_fill_q[c] <= end_fill_q[c] + 2'(end_push[c]) - 2'(end_pop[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Carriers; c++) begin
      if (end_pop[c]) begin
        end_count_q[c][0]  <= end_count_q[c][1];
        end_status_q[c][0] <= end_status_q[c][1];
      end
      if (end_push[c]) begin
        if (end_fill_q[c] == 2'd0 || (end_fill_q[c] == 2'd1 && end_pop[c])) begin
          end_count_q[c][0]  <= window.end_count;
          end_status_q[c][0] <= window.end_status;
        end else begin
          end_count_q[c][1]  <= window.end_count;
          end_status_q[c][1] <= window.end_status;
        end
      end
    end
  end

  // Burst state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= '{default: CarrierIdle};
      step_q      <= '{default: '0};
      tail_q      <= '{default: '0};
      sf_q        <= '{default: '0};
      held_q      <= '0;
      esn0_wait_q <= '0;
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        if (take_now && slot_carrier_q == carrier_t'(c)) begin
          state_q[c]     <= take_detected ? CarrierRun : CarrierDrain;
          step_q[c]      <= StepW'(FirstStep);
          tail_q[c]      <= take_detected ? take_first : estimate.rd_base;
          sf_q[c]        <= estimate.rd_burst.sf[SfTagW-1:0];
          held_q[c]      <= 1'b0;
          esn0_wait_q[c] <= 1'b0;
        end else if (end_pop[c]) begin
          state_q[c] <= CarrierIdle;
          tail_q[c]  <= end_count_q[c][0];
        end else if (trailer_pick[c]) begin
          state_q[c] <= CarrierDrain;
        end else if (accept && request_carrier_q == carrier_t'(c)) begin
          step_q[c] <= request_step + StepW'(1);
          tail_q[c] <= request_tail + count_t'(1);
          if (step_closes_block(request_step)) begin
            held_q[c] <= 1'b1;
          end
          if (request_step == StepW'(LastPilotStep)) begin
            esn0_wait_q[c] <= 1'b1;
          end
        end

        if (release_valid && release_carrier == carrier_t'(c)) begin
          held_q[c] <= 1'b0;
        end
        if (esn0_valid && esn0_carrier == carrier_t'(c)) begin
          esn0_wait_q[c] <= 1'b0;
        end
      end
    end
  end

  // A carrier leaves idle only at the take of an estimate, searched or not,
  // and returns to it only when its trailer takes the window end
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      window.tail[c]    = tail_q[c];
      window.holding[c] = state_q[c] != CarrierIdle;
    end
  end

endmodule
