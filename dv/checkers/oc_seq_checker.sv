// =============================================================================
// oc_seq_checker.sv : plan sequencing assertions
// =============================================================================

module oc_seq_checker
  import oc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                start,
    input sf_t                 target,
    input logic                bank,
    input logic                hold,
    input logic                term_drained,
    input logic                compute,
    input logic                scan_done,
    input logic                abort,
    input logic                done,
    input logic                done_cra_only,
    input logic                ready,
    input logic                ready_bank,
    input logic                ready_cra_only,
    input logic [NumBanks-1:0] bank_free,
    input logic                time_valid,
    input sf_t                 next_target,
    input logic                swap_req,
    input sf_t                 swap_target,
    input logic                swap_done,
    input logic                plan_done,
    input logic                plan_skipped
);

  // ---------------------------------------------------------------------------
  // Plan tracking
  // ---------------------------------------------------------------------------
  logic active;
  logic swapped;
  logic computed;
  logic aborted;

  // Previous cycle
  logic settled;
  sf_t  last_target;
  logic last_bank;
  logic last_hold;
  logic done_taken;
  logic last_cra_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
    last_target   <= target;
    last_bank     <= bank;
    last_hold     <= hold;
    done_taken    <= done && active && computed;
    last_cra_only <= done_cra_only;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      swapped  <= 1'b0;
      computed <= 1'b0;
      aborted  <= 1'b0;
    end else begin
      if (start) begin
        active   <= 1'b1;
        swapped  <= swap_done;
        computed <= 1'b0;
        aborted  <= 1'b0;
      end else begin
        if (swap_done) begin
          swapped <= 1'b1;
        end
        if (compute) begin
          computed <= 1'b1;
        end
        if (abort) begin
          aborted <= 1'b1;
        end
        if (active && computed && done) begin
          active <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  a_one_plan :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("%m: start while a plan is active");

  a_start_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> bank_free[bank])
  else $error("%m: start on busy bank %0d", $sampled(bank));

  a_start_time_valid :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> time_valid)
  else $error("%m: start before time is valid");

  a_start_target :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> target == $past(next_target))
  else $error("%m: start target %0h is not the next target", $sampled(target));

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else $error("%m: start longer than one cycle");

  a_target_stable :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !start |->
      (target == last_target) && (bank == last_bank))
  else $error("%m: target or bank changed without a start");

  // ---------------------------------------------------------------------------
  // Swap
  // ---------------------------------------------------------------------------
  a_swap_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req == start)
  else $error("%m: swap_req and start differ");

  a_swap_target :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> swap_target == target)
  else
    $error(
        "%m: swap target %0h differs from plan target %0h", $sampled(swap_target), $sampled(target)
    );

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  a_hold_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> hold)
  else $error("%m: hold low in the start cycle");

  a_hold_rise :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !last_hold && hold |-> start)
  else $error("%m: hold rose without a start");

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) hold && !scan_done |=> hold)
  else $error("%m: hold fell before scan_done");

  a_hold_fall :
  assert property (@(posedge clk) disable iff (!rst_n) hold && scan_done |=> !hold)
  else $error("%m: hold still high after scan_done");

  // ---------------------------------------------------------------------------
  // Compute and abort
  // ---------------------------------------------------------------------------
  a_compute_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) compute |->
      active && !start && (swapped || swap_done) && term_drained)
  else $error("%m: compute before swap_done and term_drained");

  a_compute_once :
  assert property (@(posedge clk) disable iff (!rst_n) compute |-> !computed)
  else $error("%m: second compute in one plan");

  a_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> active && computed && !aborted)
  else $error("%m: abort outside a computation or repeated");

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  a_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) ready |->
      done_taken && (ready_bank == bank) && (ready_cra_only == last_cra_only))
  else $error("%m: ready without a done of the active plan");

  a_done_event :
  assert property (@(posedge clk) disable iff (!rst_n) plan_done == ready)
  else $error("%m: plan_done event and ready differ");

  a_skip_idle :
  assert property (@(posedge clk) disable iff (!rst_n) plan_skipped |-> !active && !start)
  else $error("%m: target skipped while a plan is active");

  a_time_kept :
  assert property (@(posedge clk) disable iff (!rst_n) time_valid |=> time_valid)
  else $error("%m: time_valid fell");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, hold, compute, abort, ready, swap_req, time_valid}
  ))
  else $error("%m: control output unknown");

endmodule
