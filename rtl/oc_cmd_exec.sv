// =============================================================================
// oc_cmd_exec.sv : command executor, commit binding and bank swap
// =============================================================================

module oc_cmd_exec
  import oc_pkg::*;
#(
    parameter  int unsigned Terminals   = NumTerminals,
    localparam int unsigned QueueCountW = $clog2(CmdDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Command and response queues
    input  logic                        cmd_valid,
    output logic                        cmd_ready,
    input  command_t                    cmd,
    input  logic      [QueueCountW-1:0] cmd_count,
    output logic                        resp_valid,
    // Ready is not used. Every command reserves its response entry when it is
    // pushed, which keeps room in the response queue.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        resp_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output response_t                   resp,

    // Sequencer
    input  logic time_valid,
    input  sf_t  next_target,
    input  logic swap_req,
    input  sf_t  swap_target,
    output logic swap_done,
    input  logic hold,

    // Terminal store
    output logic    term_req_valid,
    input  logic    term_req_ready,
    output logic    term_req_logon,
    output tid_t    term_req_tid,
    output group_t  term_req_group,
    output class_t  term_req_class_min,
    output rate_t   term_req_cra_kbps,
    output rate_t   term_req_rbdc_max_kbps,
    input  logic    term_rsp_valid,
    input  result_e term_rsp_code,
    input  logic    init_done,

    // Shadow writes
    output logic                      carrier_we,
    output carrier_t                  carrier_idx,
    output logic                      carrier_enable,
    output class_t                    carrier_class,
    output logic                      modcod_we,
    output modcod_t                   modcod_idx,
    output esn0_t                     modcod_esn0_req,
    output payload_t                  modcod_payload,
    output recip_t                    modcod_recip,
    output logic                      group_we,
    output group_t                    group_idx,
    output logic     [SlotCountW-1:0] group_guarantee,
    output logic     [SlotCountW-1:0] group_cap,
    output logic     [   WeightW-1:0] group_weight,
    input  logic                      capacity_exceeded,
    output logic                      bank_swap,

    // Status
    output logic commit_pending,
    output sf_t  commit_sf,
    output logic exec_busy,
    output logic drain_active,
    output logic divider_busy
);

  // ---------------------------------------------------------------------------
  // Argument fields
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [14:0] reserved2;
    logic        enable;
    logic [4:0]  reserved1;
    class_t      carrier_class;
    logic [1:0]  reserved0;
    carrier_t    idx;
  } carrier_arg0_t;

  typedef struct packed {
    logic [3:0]  reserved1;
    esn0_t       esn0_req;
    logic [11:0] reserved0;
    modcod_t     idx;
  } modcod_arg0_t;

  typedef struct packed {
    logic [19:0] reserved;
    payload_t    payload;
  } modcod_arg1_t;

  typedef struct packed {
    logic [15:0]        reserved1;
    logic [WeightW-1:0] weight;
    logic [2:0]         reserved0;
    group_t             idx;
  } group_arg0_t;

  typedef struct packed {
    logic [2:0]            reserved1;
    logic [SlotCountW-1:0] cap;
    logic [2:0]            reserved0;
    logic [SlotCountW-1:0] guarantee;
  } group_arg1_t;

  typedef struct packed {
    logic [7:0] reserved;
    sf_t        sf;
  } commit_arg0_t;

  typedef struct packed {
    logic [4:0] reserved2;
    class_t     class_min;
    logic [2:0] reserved1;
    group_t     group;
    logic [2:0] reserved0;
    tid_t       tid;
  } term_arg0_t;

  typedef struct packed {
    rate_t rbdc_max_kbps;
    rate_t cra_kbps;
  } term_arg1_t;

  localparam class_t MaxClass = class_t'(NumClasses - 1);
  localparam logic [SlotCountW-1:0] MaxGroupSlots = SlotCountW'(NumSlots);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ExIdle,
    ExCheck,
    ExApply,
    ExDivide,
    ExDivideWait,
    ExTermWait,
    ExTermReq,
    ExTermRsp
  } exec_state_e;

  typedef enum logic [1:0] {
    PhRun,
    PhDrain,
    PhCompare,
    PhSwap
  } phase_e;

  exec_state_e                     state;
  phase_e                          phase;
  command_t                        cmd_q;
  result_e                         code_q;
  logic          [QueueCountW-1:0] drain_left;
  sf_t                             swap_target_q;
  logic                            swap_due;
  logic                            started_valid;
  sf_t                             started_target;

  // Argument bits outside the command fields are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  carrier_arg0_t                   carrier_arg0;
  modcod_arg0_t                    modcod_arg0;
  modcod_arg1_t                    modcod_arg1;
  group_arg0_t                     group_arg0;
  group_arg1_t                     group_arg1;
  commit_arg0_t                    commit_arg0;
  term_arg0_t                      term_arg0;
  term_arg1_t                      term_arg1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign carrier_arg0 = carrier_arg0_t'(cmd_q.arg0);
  assign modcod_arg0  = modcod_arg0_t'(cmd_q.arg0);
  assign modcod_arg1  = modcod_arg1_t'(cmd_q.arg1);
  assign group_arg0   = group_arg0_t'(cmd_q.arg0);
  assign group_arg1   = group_arg1_t'(cmd_q.arg1);
  assign commit_arg0  = commit_arg0_t'(cmd_q.arg0);
  assign term_arg0    = term_arg0_t'(cmd_q.arg0);
  assign term_arg1    = term_arg1_t'(cmd_q.arg1);

  assign exec_busy    = (state != ExIdle);
  assign drain_active = (phase != PhRun);

  // ---------------------------------------------------------------------------
  // Queue head
  // ---------------------------------------------------------------------------
  logic head_is_term;
  logic head_allowed;
  logic pop;

  assign head_is_term = (cmd.opcode == OpLogon) || (cmd.opcode == OpLogoff);

  always_comb begin
    case (phase)
      PhRun: head_allowed = !(head_is_term && hold);
      PhDrain: head_allowed = (drain_left != '0);
      PhCompare, PhSwap: head_allowed = 1'b0;
      default: head_allowed = 1'b0;
    endcase
  end

  assign cmd_ready = (state == ExIdle) && head_allowed;
  assign pop       = cmd_valid && cmd_ready;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A commit for P that runs between the swap for P and the advance of
  // next_target would bind to P + 1. It is refused as late instead.
  logic    commit_before_next;
  logic    commit_on_started;
  logic    commit_late;
  logic    tid_range;
  result_e check_code;

  assign commit_before_next = !sf_at_or_after(commit_arg0.sf, next_target);
  assign commit_on_started  = started_valid && (next_target == started_target)
                           && (commit_arg0.sf == started_target);
  assign commit_late = time_valid && (commit_before_next || commit_on_started);
  assign tid_range = ({1'b0, term_arg0.tid} >= (TidW + 1)'(Terminals));

  always_comb begin
    case (cmd_q.opcode)
      OpNop: check_code = RcOk;

      OpStageCarrier: begin
        if (commit_pending) check_code = RcCommitPending;
        else if (carrier_arg0.carrier_class > MaxClass) check_code = RcRange;
        else check_code = RcOk;
      end

      OpStageModcod: check_code = commit_pending ? RcCommitPending : RcOk;

      OpStageGroup: begin
        if (commit_pending) check_code = RcCommitPending;
        else if (group_arg1.guarantee > MaxGroupSlots || group_arg1.cap > MaxGroupSlots)
          check_code = RcRange;
        else check_code = RcOk;
      end

      OpCommit: begin
        if (commit_pending) check_code = RcCommitPending;
        else if (commit_late) check_code = RcCommitLate;
        else if (capacity_exceeded) check_code = RcCapacity;
        else check_code = RcOk;
      end

      OpLogon: begin
        if (tid_range || term_arg0.class_min > MaxClass) check_code = RcRange;
        else check_code = RcOk;
      end

      OpLogoff: check_code = tid_range ? RcRange : RcOk;

      default: check_code = RcBadOpcode;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  logic   div_in_valid;
  logic   div_in_ready;
  logic   div_out_valid;
  logic   div_out_ready;
  recip_t div_recip;

  assign div_in_valid  = (state == ExDivide);
  assign div_out_ready = (state == ExDivideWait);

  oc_recip_div u_recip_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (div_in_valid),
      .in_ready  (div_in_ready),
      .in_payload(modcod_arg1.payload),
      .out_valid (div_out_valid),
      .out_ready (div_out_ready),
      .out_recip (div_recip),
      .busy      (divider_busy)
  );

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------
  logic apply_ok;
  logic term_accepted;
  logic cmd_is_term;

  assign cmd_is_term   = (cmd_q.opcode == OpLogon) || (cmd_q.opcode == OpLogoff);
  assign apply_ok      = (state == ExApply) && (code_q == RcOk);
  assign term_accepted = term_req_valid && term_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= ExIdle;
      cmd_q          <= '0;
      code_q         <= RcOk;
      term_req_valid <= 1'b0;
    end else begin
      case (state)
        ExIdle: begin
          if (pop) begin
            cmd_q <= cmd;
            state <= ExCheck;
          end
        end

        ExCheck: begin
          code_q <= check_code;
          if (check_code == RcOk && cmd_q.opcode == OpStageModcod) begin
            state <= ExDivide;
          end else if (check_code == RcOk && cmd_is_term) begin
            state <= ExTermWait;
          end else begin
            state <= ExApply;
          end
        end

        ExApply: state <= ExIdle;

        ExDivide: begin
          if (div_in_ready) begin
            state <= ExDivideWait;
          end
        end

        ExDivideWait: begin
          if (div_out_valid) begin
            state <= ExIdle;
          end
        end

        ExTermWait: begin
          if (init_done) begin
            term_req_valid <= 1'b1;
            state          <= ExTermReq;
          end
        end

        ExTermReq: begin
          if (term_req_ready) begin
            term_req_valid <= 1'b0;
            state          <= term_rsp_valid ? ExIdle : ExTermRsp;
          end
        end

        ExTermRsp: begin
          if (term_rsp_valid) begin
            state <= ExIdle;
          end
        end

        default: state <= ExIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Responses and table writes
  // ---------------------------------------------------------------------------
  logic term_done;
  logic modcod_done;

  assign term_done = (state == ExTermRsp && term_rsp_valid)
                  || (state == ExTermReq && term_accepted && term_rsp_valid);
  assign modcod_done = (state == ExDivideWait) && div_out_valid;

  assign resp_valid = (state == ExApply) || modcod_done || term_done;
  assign resp = '{
          tag: cmd_q.tag,
          opcode: cmd_q.opcode,
          code: term_done ? term_rsp_code : code_q
      };

  assign carrier_we = apply_ok && (cmd_q.opcode == OpStageCarrier);
  assign carrier_idx = carrier_arg0.idx;
  assign carrier_enable = carrier_arg0.enable;
  assign carrier_class = carrier_arg0.carrier_class;

  assign modcod_we = modcod_done;
  assign modcod_idx = modcod_arg0.idx;
  assign modcod_esn0_req = modcod_arg0.esn0_req;
  assign modcod_payload = modcod_arg1.payload;
  assign modcod_recip = div_recip;

  assign group_we = apply_ok && (cmd_q.opcode == OpStageGroup);
  assign group_idx = group_arg0.idx;
  assign group_guarantee = group_arg1.guarantee;
  assign group_cap = group_arg1.cap;
  assign group_weight = group_arg0.weight;

  assign term_req_logon = (cmd_q.opcode == OpLogon);
  assign term_req_tid = term_arg0.tid;
  assign term_req_group = term_arg0.group;
  assign term_req_class_min = term_arg0.class_min;
  assign term_req_cra_kbps = term_arg1.cra_kbps;
  assign term_req_rbdc_max_kbps = term_arg1.rbdc_max_kbps;

  // ---------------------------------------------------------------------------
  // Drain and bank swap
  // ---------------------------------------------------------------------------
  // The head popped in the request cycle was queued before it and counts
  // toward the drain. A push in that cycle is not yet in cmd_count.
  assign bank_swap = (phase == PhSwap) && swap_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase          <= PhRun;
      drain_left     <= '0;
      swap_target_q  <= '0;
      swap_due       <= 1'b0;
      swap_done      <= 1'b0;
      commit_pending <= 1'b0;
      commit_sf      <= '0;
      started_valid  <= 1'b0;
      started_target <= '0;
    end else begin
      swap_done <= 1'b0;

      case (phase)
        PhRun: begin
          if (swap_req) begin
            drain_left    <= cmd_count - QueueCountW'(pop);
            swap_target_q <= swap_target;
            phase         <= PhDrain;
          end
        end

        PhDrain: begin
          if (pop) begin
            drain_left <= drain_left - 1'b1;
          end
          if (drain_left == '0 && state == ExIdle) begin
            phase <= PhCompare;
          end
        end

        PhCompare: begin
          swap_due <= commit_pending && sf_at_or_after(swap_target_q, commit_sf);
          phase    <= PhSwap;
        end

        PhSwap: begin
          swap_done      <= 1'b1;
          started_valid  <= 1'b1;
          started_target <= swap_target_q;
          phase          <= PhRun;
        end

        default: phase <= PhRun;
      endcase

      if (apply_ok && cmd_q.opcode == OpCommit) begin
        commit_pending <= 1'b1;
        commit_sf      <= commit_arg0.sf;
      end else if (bank_swap) begin
        commit_pending <= 1'b0;
      end

      if (phase != PhSwap && started_valid && next_target != started_target) begin
        started_valid <= 1'b0;
      end
    end
  end

endmodule
