// =============================================================================
// oc_cmd_checker.sv : register port, queue and bank swap assertions
// =============================================================================

module oc_cmd_checker
  import oc_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(CmdDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [AxiAddrW-1:0] s_axil_awaddr,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [AxiDataW-1:0] s_axil_wdata,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [AxiAddrW-1:0] s_axil_araddr,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [AxiDataW-1:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic                irq,

    // Write and read decisions of the register block
    input logic                write_fire,
    input logic                write_error,
    input logic                read_fire,
    input logic [AxiDataW-1:0] read_data,
    input logic                read_error,

    // Queues
    input logic                   cmd_push_valid,
    input logic                   cmd_push_ready,
    input logic                   cmd_pop_valid,
    input logic                   cmd_pop_ready,
    input logic [QueueCountW-1:0] cmd_count,
    input logic [QueueCountW-1:0] cmd_reserved,
    input logic                   resp_push_valid,
    input logic                   resp_push_ready,
    input logic [QueueCountW-1:0] resp_count,
    input logic                   exec_busy,

    // Drain and swap
    input logic swap_req,
    input sf_t  swap_target,
    input logic swap_done,
    input logic commit_pending,
    input sf_t  commit_sf,
    input logic drain_active,
    input logic bank_swap,
    input logic divider_busy,
    input logic hold,

    // Terminal store
    input logic term_req_valid,
    input logic term_req_ready,
    input logic term_req_logon,
    input tid_t term_req_tid,
    input logic term_rsp_valid
);

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  logic                   in_reset;
  logic [            1:0] aw_open;
  logic [            1:0] w_open;
  logic [            1:0] ar_open;
  logic                   swap_open;
  logic [QueueCountW-1:0] drain_expected;
  sf_t                    target_seen;
  logic                   swap_seen;
  logic                   term_open;

  logic                   aw_take;
  logic                   w_take;
  logic                   b_take;
  logic                   ar_take;
  logic                   r_take;
  logic                   resp_push;
  logic [            1:0] bresp_expected;
  logic [            1:0] rresp_expected;

  assign aw_take   = s_axil_awvalid && s_axil_awready;
  assign w_take    = s_axil_wvalid && s_axil_wready;
  assign b_take    = s_axil_bvalid && s_axil_bready;
  assign ar_take   = s_axil_arvalid && s_axil_arready;
  assign r_take    = s_axil_rvalid && s_axil_rready;
  assign resp_push = resp_push_valid && resp_push_ready;

  assign bresp_expected = write_error ? 2'b10 : 2'b00;
  assign rresp_expected = read_error ? 2'b10 : 2'b00;

  // The reset check needs a known start, as it has no reset of its own.
  initial in_reset = 1'b0;

  always @(posedge clk) begin
    in_reset <= !rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open        <= '0;
      w_open         <= '0;
      ar_open        <= '0;
      swap_open      <= 1'b0;
      drain_expected <= '0;
      target_seen    <= '0;
      swap_seen      <= 1'b0;
      term_open      <= 1'b0;
    end else begin
      aw_open <= aw_open + 2'(aw_take) - 2'(b_take);
      w_open <= w_open + 2'(w_take) - 2'(b_take);
      ar_open <= ar_open + 2'(ar_take) - 2'(r_take);

      swap_seen <= bank_swap;
      if (swap_req) begin
        target_seen    <= swap_target;
        swap_open      <= 1'b1;
        drain_expected <= cmd_count + QueueCountW'(exec_busy) - QueueCountW'(resp_push);
      end else begin
        if (swap_done) begin
          swap_open <= 1'b0;
        end
        if (swap_open && resp_push) begin
          drain_expected <= drain_expected - 1'b1;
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
  // Reset
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !term_req_valid && !irq)
  else $error("%m: register port active during reset");

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("%m: AW changed before ready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("%m: W changed before ready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("%m: AR changed before ready");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("%m: B changed before ready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ))
  else $error("%m: R changed before ready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 2'd1 && w_open <= 2'd1)
  else $error("%m: more than one write in flight");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_open == 2'd1 && w_open == 2'd1)
  else $error("%m: write response without address and data");

  a_write_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire |=> s_axil_bvalid && s_axil_bresp == $past(
      bresp_expected
  ))
  else $error("%m: write answered with the wrong response code");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= 2'd1)
  else $error("%m: more than one read in flight");

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire |=> s_axil_rvalid && {s_axil_rresp, s_axil_rdata} == $past(
      {rresp_expected, read_data}
  ))
  else $error("%m: read answered with the wrong response code or data");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open == 2'd1)
  else $error("%m: read data without address");

  a_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ))
  else $error("%m: register port control unknown");

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push_valid |-> cmd_push_ready)
  else $error("%m: command pushed into a full queue");

  a_resp_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push_valid |-> resp_push_ready)
  else $error("%m: response queue full at execution");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_reserved <= QueueCountW'(CmdDepth))
  else $error("%m: %0d reservations above depth", cmd_reserved);

  a_reserved_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_reserved == cmd_count + resp_count + QueueCountW'(exec_busy))
  else
    $error(
        "%m: reservations %0d, queued %0d, executing %0d, responses %0d",
        cmd_reserved,
        cmd_count,
        exec_busy,
        resp_count
    );

  a_pop_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pop_valid && cmd_pop_ready |-> !exec_busy)
  else $error("%m: command popped while one executes");

  a_resp_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push_valid |-> exec_busy)
  else $error("%m: response without a command");

  // ---------------------------------------------------------------------------
  // Drain and bank swap
  // ---------------------------------------------------------------------------
  a_no_swap_while_dividing :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swap |-> !divider_busy)
  else $error("%m: bank swap while the divider is busy");

  a_swap_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_swap |-> drain_active && !exec_busy && swap_open)
  else $error("%m: bank swap outside the drain");

  a_no_request_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !swap_open && !drain_active)
  else $error("%m: swap request while a drain is open");

  a_done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |-> swap_open && !drain_active)
  else $error("%m: swap done without a request");

  a_drain_exact :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |-> drain_expected == '0)
  else $error("%m: swap done with %0d queued commands not executed", drain_expected);

  a_drain_nothing_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_open && !swap_req && resp_push |-> drain_expected != '0)
  else $error("%m: command executed in the drain that was queued after the start");

  // The swap cycle comes just before swap_done, while the pending commit is
  // still visible.
  a_swap_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |-> swap_seen == $past(
      commit_pending && sf_at_or_after(target_seen, commit_sf)
  ))
  else $error("%m: swap decision does not match the pending commit");

  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swap |=> !bank_swap)
  else $error("%m: bank swap held for two cycles");

  // ---------------------------------------------------------------------------
  // Terminal store
  // ---------------------------------------------------------------------------
  a_term_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_req_valid && !term_req_ready |=>
      term_req_valid && $stable(
      {term_req_logon, term_req_tid}
  ))
  else $error("%m: terminal request changed before ready");

  a_term_not_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_req_valid && hold && !swap_req |-> drain_active)
  else $error("%m: logon or logoff presented during the hold after the drain");

  a_term_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_rsp_valid |-> term_open || (term_req_valid && term_req_ready))
  else $error("%m: terminal response without a request");

  a_term_single :
  assert property (@(posedge clk) disable iff (!rst_n) term_open |-> !term_req_valid)
  else $error("%m: second terminal request before the response");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) bank_swap);

  c_swap_without_commit :
  cover property (@(posedge clk) disable iff (!rst_n) swap_done && !$past(bank_swap, 1));

  c_drain_with_division :
  cover property (@(posedge clk) disable iff (!rst_n) drain_active && divider_busy);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_reserved == QueueCountW'(CmdDepth));

  c_term_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) term_req_valid && term_req_ready && hold);

endmodule
