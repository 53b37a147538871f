// =============================================================================
// oc_cmd.sv : command queue, registers and table banks
// =============================================================================

module oc_cmd
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [AxiAddrW-1:0] s_axil_awaddr,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [AxiDataW-1:0] s_axil_wdata,
    // The strobes are ignored because every write covers the whole register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [         1:0] s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [AxiAddrW-1:0] s_axil_araddr,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [AxiDataW-1:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,

    // Units
    oc_tables_if.cmd    tables,
    oc_commit_if.cmd    commit,
    oc_termcmd_if.cmd   termcmd,
    oc_plan_ctrl_if.cmd plan,
    oc_event_if.cmd     events,

    output logic irq
);

  localparam int unsigned QueueCountW = $clog2(CmdDepth + 1);

  // ---------------------------------------------------------------------------
  // Unit signals
  // ---------------------------------------------------------------------------
  logic    time_valid;
  sf_t     next_target;
  logic    swap_req;
  sf_t     swap_target;
  logic    swap_done;
  logic    hold;
  logic    plan_done;
  sf_t     current_sf;

  logic    term_req_valid;
  logic    term_req_ready;
  logic    term_req_logon;
  tid_t    term_req_tid;
  group_t  term_req_group;
  class_t  term_req_class_min;
  rate_t   term_req_cra_kbps;
  rate_t   term_req_rbdc_max_kbps;
  logic    term_rsp_valid;
  result_e term_rsp_code;
  logic    init_done;

  assign time_valid                = commit.time_valid;
  assign next_target               = commit.next_target;
  assign swap_req                  = commit.swap_req;
  assign swap_target               = commit.swap_target;
  assign commit.swap_done          = swap_done;
  assign hold                      = plan.hold;
  assign plan_done                 = plan.done;
  assign current_sf                = plan.current_sf;

  assign termcmd.req_valid         = term_req_valid;
  assign term_req_ready            = termcmd.req_ready;
  assign termcmd.req_logon         = term_req_logon;
  assign termcmd.req_tid           = term_req_tid;
  assign termcmd.req_group         = term_req_group;
  assign termcmd.req_class_min     = term_req_class_min;
  assign termcmd.req_cra_kbps      = term_req_cra_kbps;
  assign termcmd.req_rbdc_max_kbps = term_req_rbdc_max_kbps;
  assign term_rsp_valid            = termcmd.rsp_valid;
  assign term_rsp_code             = termcmd.rsp_code;
  assign init_done                 = termcmd.init_done;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  logic                        cmd_push_valid;
  logic                        cmd_push_ready;
  command_t                    cmd_push_data;
  logic                        cmd_pop_valid;
  logic                        cmd_pop_ready;
  command_t                    cmd_pop_data;
  logic      [QueueCountW-1:0] cmd_count;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [QueueCountW-1:0] cmd_reserved;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        cmd_overflow;

  logic                        resp_push_valid;
  logic                        resp_push_ready;
  response_t                   resp_push_data;
  logic                        resp_pop_valid;
  logic                        resp_pop_ready;
  response_t                   resp_pop_data;
  logic      [QueueCountW-1:0] resp_count;

  oc_fifo #(
      .Width($bits(command_t)),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push_valid),
      .in_ready (cmd_push_ready),
      .in_data  (cmd_push_data),
      .out_valid(cmd_pop_valid),
      .out_ready(cmd_pop_ready),
      .out_data (cmd_pop_data),
      .count    (cmd_count)
  );

  oc_fifo #(
      .Width($bits(response_t)),
      .Depth(CmdDepth)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resp_push_valid),
      .in_ready (resp_push_ready),
      .in_data  (resp_push_data),
      .out_valid(resp_pop_valid),
      .out_ready(resp_pop_ready),
      .out_data (resp_pop_data),
      .count    (resp_count)
  );

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  logic                                 commit_pending;
  sf_t                                  commit_sf;
  epoch_t                               epoch;
  logic   [NumCounters-1:0][CountW-1:0] counters;
  logic   [    NumIrqs-1:0]             irq_events;

  oc_cmd_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .cmd_push_valid(cmd_push_valid),
      .cmd_push_ready(cmd_push_ready),
      .cmd_push_data (cmd_push_data),
      .cmd_reserved  (cmd_reserved),
      .cmd_overflow  (cmd_overflow),
      .resp_pop_valid(resp_pop_valid),
      .resp_pop_ready(resp_pop_ready),
      .resp_pop_data (resp_pop_data),
      .resp_count    (resp_count),
      .init_done     (init_done),
      .time_valid    (time_valid),
      .hold          (hold),
      .swap_req      (swap_req),
      .plan_done     (plan_done),
      .commit_pending(commit_pending),
      .commit_sf     (commit_sf),
      .current_sf    (current_sf),
      .next_target   (next_target),
      .epoch         (epoch),
      .counters      (counters),
      .irq_events    (irq_events),
      .irq           (irq),
      .cfg           (tables.cfg)
  );

  oc_cmd_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .events      (events),
      .cmd_overflow(cmd_overflow),
      .counters    (counters),
      .irq_events  (irq_events)
  );

  // ---------------------------------------------------------------------------
  // Executor and tables
  // ---------------------------------------------------------------------------
  logic                      carrier_we;
  carrier_t                  carrier_idx;
  logic                      carrier_enable;
  class_t                    carrier_class;
  logic                      modcod_we;
  modcod_t                   modcod_idx;
  esn0_t                     modcod_esn0_req;
  payload_t                  modcod_payload;
  recip_t                    modcod_recip;
  logic                      group_we;
  group_t                    group_idx;
  logic     [SlotCountW-1:0] group_guarantee;
  logic     [SlotCountW-1:0] group_cap;
  logic     [   WeightW-1:0] group_weight;
  logic                      capacity_exceeded;
  logic                      bank_swap;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      exec_busy;
  logic                      drain_active;
  logic                      divider_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  oc_cmd_exec #(
      .Terminals(Terminals)
  ) u_exec (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_valid             (cmd_pop_valid),
      .cmd_ready             (cmd_pop_ready),
      .cmd                   (cmd_pop_data),
      .cmd_count             (cmd_count),
      .resp_valid            (resp_push_valid),
      .resp_ready            (resp_push_ready),
      .resp                  (resp_push_data),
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
      .active_carrier_enable (tables.carrier_enable),
      .active_carrier_class  (tables.carrier_class),
      .active_modcod_esn0_req(tables.modcod_esn0_req),
      .active_modcod_payload (tables.modcod_payload),
      .active_modcod_recip   (tables.modcod_recip),
      .active_group_guarantee(tables.group_guarantee),
      .active_group_cap      (tables.group_cap),
      .active_group_weight   (tables.group_weight),
      .epoch                 (epoch)
  );

  assign tables.epoch = epoch;

endmodule
