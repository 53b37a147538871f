// =============================================================================
// oc_cmd_fv.sv : bank swap proof harness
// =============================================================================

module oc_cmd_fv
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = 16,
    parameter int unsigned Queued    = CmdDepth
) (
    input logic clk,

    // Command queue
    input logic     push_valid,
    input command_t push_data,

    // Sequencer
    input logic time_valid,
    input sf_t  next_target,
    input logic swap_req,
    input sf_t  swap_target,
    input logic hold,

    // Terminal store
    input logic    term_req_ready,
    input logic    term_rsp_valid,
    input result_e term_rsp_code,
    input logic    init_done
);

  localparam int unsigned QueueCountW = $clog2(CmdDepth + 1);
  // Longest command: pop, check, divider start, RecipW steps and the result
  localparam int unsigned ModcodCycles = RecipW + 4;
  localparam int unsigned TermCycles = 5;
  localparam int unsigned SwapBound = Queued * ModcodCycles + 3;
  localparam int unsigned ElapsedW = $clog2(SwapBound + 2);
  localparam int unsigned BankW = NumCarriers * (1 + ClassW)
      + NumModcods * (Esn0W + PayloadW + RecipW) + NumGroups * (2 * SlotCountW + WeightW);

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                        cmd_valid;
  logic                                        cmd_ready;
  command_t                                    cmd;
  logic      [QueueCountW-1:0]                 cmd_count;
  logic                                        push_ready;

  logic                                        resp_valid;
  response_t                                   resp;
  logic                                        swap_done;

  logic                                        term_req_valid;
  logic                                        term_req_logon;
  tid_t                                        term_req_tid;
  group_t                                      term_req_group;
  class_t                                      term_req_class_min;
  rate_t                                       term_req_cra_kbps;
  rate_t                                       term_req_rbdc_max_kbps;

  logic                                        carrier_we;
  carrier_t                                    carrier_idx;
  logic                                        carrier_enable;
  class_t                                      carrier_class;
  logic                                        modcod_we;
  modcod_t                                     modcod_idx;
  esn0_t                                       modcod_esn0_req;
  payload_t                                    modcod_payload;
  recip_t                                      modcod_recip;
  logic                                        group_we;
  group_t                                      group_idx;
  logic      [ SlotCountW-1:0]                 group_guarantee;
  logic      [ SlotCountW-1:0]                 group_cap;
  logic      [    WeightW-1:0]                 group_weight;
  logic                                        capacity_exceeded;
  logic                                        bank_swap;

  logic                                        commit_pending;
  sf_t                                         commit_sf;
  logic                                        exec_busy;
  logic                                        drain_active;
  logic                                        divider_busy;

  logic      [NumCarriers-1:0]                 active_carrier_enable;
  class_t    [NumCarriers-1:0]                 active_carrier_class;
  esn0_t     [ NumModcods-1:0]                 active_modcod_esn0_req;
  payload_t  [ NumModcods-1:0]                 active_modcod_payload;
  recip_t    [ NumModcods-1:0]                 active_modcod_recip;
  logic      [  NumGroups-1:0][SlotCountW-1:0] active_group_guarantee;
  logic      [  NumGroups-1:0][SlotCountW-1:0] active_group_cap;
  logic      [  NumGroups-1:0][   WeightW-1:0] active_group_weight;
  epoch_t                                      epoch;

  oc_fifo #(
      .Width($bits(command_t)),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_data),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd),
      .count    (cmd_count)
  );

  oc_cmd_exec #(
      .Terminals(Terminals)
  ) u_exec (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_valid             (cmd_valid),
      .cmd_ready             (cmd_ready),
      .cmd                   (cmd),
      .cmd_count             (cmd_count),
      .resp_valid            (resp_valid),
      .resp_ready            (1'b1),
      .resp                  (resp),
      .time_valid            (time_valid),
      .next_target           (next_target),
      .swap_req              (swap_req),
      .swap_target           (swap_target),
      .swap_done             (swap_done),
      .hold                  (hold),
      .term_req_valid        (term_req_valid),
      .term_req_ready        (term_req_ready),
      .term_req_logon        (term_req_logon),
      .term_req_tid          (term_req_tid),
      .term_req_group        (term_req_group),
      .term_req_class_min    (term_req_class_min),
      .term_req_cra_kbps     (term_req_cra_kbps),
      .term_req_rbdc_max_kbps(term_req_rbdc_max_kbps),
      .term_rsp_valid        (term_rsp_valid),
      .term_rsp_code         (term_rsp_code),
      .init_done             (init_done),
      .carrier_we            (carrier_we),
      .carrier_idx           (carrier_idx),
      .carrier_enable        (carrier_enable),
      .carrier_class         (carrier_class),
      .modcod_we             (modcod_we),
      .modcod_idx            (modcod_idx),
      .modcod_esn0_req       (modcod_esn0_req),
      .modcod_payload        (modcod_payload),
      .modcod_recip          (modcod_recip),
      .group_we              (group_we),
      .group_idx             (group_idx),
      .group_guarantee       (group_guarantee),
      .group_cap             (group_cap),
      .group_weight          (group_weight),
      .capacity_exceeded     (capacity_exceeded),
      .bank_swap             (bank_swap),
      .commit_pending        (commit_pending),
      .commit_sf             (commit_sf),
      .exec_busy             (exec_busy),
      .drain_active          (drain_active),
      .divider_busy          (divider_busy)
  );

  oc_cmd_tables u_tables (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .carrier_we            (carrier_we),
      .carrier_idx           (carrier_idx),
      .carrier_enable        (carrier_enable),
      .carrier_class         (carrier_class),
      .modcod_we             (modcod_we),
      .modcod_idx            (modcod_idx),
      .modcod_esn0_req       (modcod_esn0_req),
      .modcod_payload        (modcod_payload),
      .modcod_recip          (modcod_recip),
      .group_we              (group_we),
      .group_idx             (group_idx),
      .group_guarantee       (group_guarantee),
      .group_cap             (group_cap),
      .group_weight          (group_weight),
      .bank_swap             (bank_swap),
      .capacity_exceeded     (capacity_exceeded),
      .active_carrier_enable (active_carrier_enable),
      .active_carrier_class  (active_carrier_class),
      .active_modcod_esn0_req(active_modcod_esn0_req),
      .active_modcod_payload (active_modcod_payload),
      .active_modcod_recip   (active_modcod_recip),
      .active_group_guarantee(active_group_guarantee),
      .active_group_cap      (active_group_cap),
      .active_group_weight   (active_group_weight),
      .epoch                 (epoch)
  );

  // ---------------------------------------------------------------------------
  // Bank images
  // ---------------------------------------------------------------------------
  logic [BankW-1:0] active_bank;
  logic [BankW-1:0] shadow_bank;

  assign active_bank = {
    active_carrier_enable,
    active_carrier_class,
    active_modcod_esn0_req,
    active_modcod_payload,
    active_modcod_recip,
    active_group_guarantee,
    active_group_cap,
    active_group_weight
  };

  assign shadow_bank = {
    u_tables.shadow_carrier_enable,
    u_tables.shadow_carrier_class,
    u_tables.shadow_modcod_esn0_req,
    u_tables.shadow_modcod_payload,
    u_tables.shadow_modcod_recip,
    u_tables.shadow_group_guarantee,
    u_tables.shadow_group_cap,
    u_tables.shadow_group_weight
  };

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                  started;
  logic   [   BankW-1:0] last_bank;
  epoch_t                last_epoch;
  logic                  last_swap;
  logic                  last_init_done;
  logic                  swap_open;
  sf_t                   target_seen;
  logic                  swapped;
  logic                  term_open;
  logic   [ElapsedW-1:0] elapsed;
  logic                  store_wait;
  logic                  shadow_write;
  logic                  commit_due;

  // Cycles spent waiting for the terminal store do not count toward the bound.
  assign store_wait = !init_done
                   || (term_req_valid && !term_req_ready)
                   || (term_open && !term_rsp_valid);
  assign shadow_write = carrier_we || modcod_we || group_we;
  assign commit_due = commit_pending && sf_at_or_after(target_seen, commit_sf);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b0;
      swap_open   <= 1'b0;
      target_seen <= '0;
      swapped     <= 1'b0;
      term_open   <= 1'b0;
      elapsed     <= '0;
    end else begin
      started <= 1'b1;

      if (swap_req) begin
        swap_open   <= 1'b1;
        target_seen <= swap_target;
        swapped     <= 1'b0;
        elapsed     <= ElapsedW'(!store_wait);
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

  always_ff @(posedge clk) begin
    last_bank      <= active_bank;
    last_epoch     <= epoch;
    last_swap      <= bank_swap;
    last_init_done <= init_done;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      m_one_swap_open : assume (!(swap_req && swap_open));
      m_init_done_kept : assume (!started || !last_init_done || init_done);
      m_term_rsp_asked :
      assume (!term_rsp_valid || term_open || (term_req_valid && term_req_ready));
`ifdef OC_FV_BOUND
      // The register block reserves a response entry for every command, so
      // no more than CmdDepth commands are queued or executing.
      m_queue_bound : assume (32'(cmd_count) + 32'(exec_busy) <= Queued);
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Bank swap
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_active_held :
      assert (!started || last_swap || (active_bank == last_bank && epoch == last_epoch));
      a_epoch_step : assert (!started || !last_swap || epoch == last_epoch + 1'b1);
      a_swap_requested : assert (!bank_swap || (swap_open && !swapped));
      a_swap_due : assert (!bank_swap || commit_due);
      a_due_taken : assert (!swap_done || !commit_due);
      a_shadow_copied :
      assert (!started || !last_swap || (shadow_bank == active_bank && !commit_pending));
      a_swap_idle : assert (!bank_swap || !exec_busy);
      a_stage_free : assert (!shadow_write || !commit_pending);
      a_swap_not_dividing : assert (!bank_swap || !divider_busy);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  // These invariants make the properties inductive and are proved with them.
  logic divider_running;
  logic drain;
  logic compare;
  logic swap;

  assign divider_running = divider_busy && !u_exec.u_recip_div.out_valid;
  assign drain           = u_exec.u_fv_tap.phase_drain;
  assign compare         = u_exec.u_fv_tap.phase_compare;
  assign swap            = u_exec.u_fv_tap.phase_swap;

  always_comb begin
    if (rst_n) begin
      l_open : assert (swap_open == (drain_active || swap_done));
      l_target : assert (!drain_active || target_seen == u_exec.swap_target_q);
      l_idle_after_drain : assert (!(compare || swap) || !exec_busy);
      l_due : assert (!swap || u_exec.swap_due == commit_due);
      l_swapped : assert (!swapped || !drain_active);
      l_divider : assert (divider_busy == u_exec.u_fv_tap.divide_wait);
      l_divide_free :
      assert (!(u_exec.u_fv_tap.dividing || u_exec.u_fv_tap.divide_wait) || !commit_pending);
      l_term_valid : assert (term_req_valid == u_exec.u_fv_tap.term_request);
      l_term_open : assert (term_open == u_exec.u_fv_tap.term_response);
      l_queue : assert (32'(cmd_count) <= CmdDepth);
    end
  end

`ifdef OC_FV_BOUND
  // ---------------------------------------------------------------------------
  // Swap latency
  // ---------------------------------------------------------------------------
  // Cycles still to run before swap_done, counted as the bound counts them.
  // Every cycle that is not a store wait lowers this figure by one.
  int unsigned command_left;
  int unsigned swap_left;

  always_comb begin
    if (u_exec.u_fv_tap.checking)
      command_left = u_exec.cmd_is_term ? TermCycles - 1 : ModcodCycles - 1;
    else if (u_exec.u_fv_tap.dividing) command_left = ModcodCycles - 2;
    else if (u_exec.u_fv_tap.divide_wait)
      command_left = divider_running ? 32'(u_exec.u_recip_div.steps_left) + 1 : 1;
    else if (u_exec.u_fv_tap.term_wait) command_left = 3;
    else if (u_exec.u_fv_tap.term_request) command_left = 2;
    else if (u_exec.u_fv_tap.term_response || u_exec.u_fv_tap.applying) command_left = 1;
    else command_left = 0;

    if (drain && !exec_busy && u_exec.drain_left != '0)
      swap_left = 32'(u_exec.drain_left - 1'b1) * ModcodCycles
          + (u_exec.head_is_term ? TermCycles : ModcodCycles) + 3;
    else if (drain) swap_left = 32'(u_exec.drain_left) * ModcodCycles + command_left + 3;
    else if (compare) swap_left = 2;
    else if (swap) swap_left = 1;
    else swap_left = 0;
  end

  always_comb begin
    if (rst_n) begin
      l_steps :
      assert (!divider_running || (u_exec.u_recip_div.steps_left != '0
                        && 32'(u_exec.u_recip_div.steps_left) <= RecipW));
      l_drain_queued : assert (!drain || u_exec.drain_left <= cmd_count);
      l_swap_left : assert (!swap_open || 32'(elapsed) + swap_left <= SwapBound);
      a_swap_bound : assert (!swap_open || 32'(elapsed) <= SwapBound);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_swap_bound : cover (swap_done && 32'(elapsed) == SwapBound);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_swap : cover (bank_swap);
      c_swap_skipped : cover (swap_done && !swapped);
      c_stage_in_drain : cover (drain && shadow_write);
    end
  end

endmodule
