// =============================================================================
// oc_cmd_regs.sv : AXI4-Lite register block
// =============================================================================

module oc_cmd_regs
  import oc_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(CmdDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [AxiAddrW-1:0] s_axil_awaddr,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [AxiDataW-1:0] s_axil_wdata,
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

    // Command queue
    output logic                       cmd_push_valid,
    input  logic                       cmd_push_ready,
    output command_t                   cmd_push_data,
    output logic     [QueueCountW-1:0] cmd_reserved,
    output logic                       cmd_overflow,

    // Response queue
    input  logic                        resp_pop_valid,
    output logic                        resp_pop_ready,
    input  response_t                   resp_pop_data,
    input  logic      [QueueCountW-1:0] resp_count,

    // Status
    input logic   init_done,
    input logic   time_valid,
    input logic   hold,
    input logic   swap_req,
    input logic   plan_done,
    input logic   commit_pending,
    input sf_t    commit_sf,
    input sf_t    current_sf,
    input sf_t    next_target,
    input epoch_t epoch,

    // Counters and interrupt
    input  logic [NumCounters-1:0][CountW-1:0] counters,
    input  logic [    NumIrqs-1:0]             irq_events,
    output logic                               irq,

    output config_t cfg
);

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  localparam int unsigned LeadMax = 64;
  localparam int unsigned CounterIndexW = 5;
  localparam int unsigned CounterPageLsb = CounterIndexW + 2;
  localparam logic [AxiAddrW-1:CounterPageLsb] CounterPage = RegCntBase[AxiAddrW-1:CounterPageLsb];

  typedef struct packed {
    logic [26:0] reserved;
    logic        commit_pending;
    logic        hold;
    logic        plan_active;
    logic        time_valid;
    logic        init_done;
  } status_reg_t;

  typedef struct packed {
    logic [15:0]     reserved1;
    logic [TagW-1:0] tag;
    logic [3:0]      reserved0;
    opcode_e         opcode;
  } push_reg_t;

  typedef struct packed {
    logic            valid;
    logic [14:0]     reserved;
    logic [TagW-1:0] tag;
    opcode_e         opcode;
    result_e         code;
  } resp_reg_t;

  typedef struct packed {
    logic [16:0]        reserved;
    logic [ShiftW-1:0]  smooth_shift;
    logic [HystW-1:0]   hyst_n;
    logic [MarginW-1:0] margin;
  } mcs_reg_t;

  typedef struct packed {
    logic       pending;
    logic [6:0] reserved;
    sf_t        sf;
  } commit_reg_t;

  localparam config_t ConfigReset = '{
      lead: LeadW'(16),
      min_lead: LeadW'(2),
      deadline: DeadlineW'(800_000),
      margin: MarginW'(8),
      hyst_n: HystW'(4),
      smooth_shift: ShiftW'(2),
      esn0_init: '0,
      rbdc_timeout: TimeoutW'(8),
      fca_max: BurstCountW'(4),
      vbdc_limit: 24'h0F_FFFF
  };

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  logic      [AxiAddrW-1:0] aw_addr;
  logic      [AxiDataW-1:0] w_data;
  logic                     write_fire;
  logic                     write_error;
  logic                     queue_full;
  logic                     lead_legal;
  // Bits outside the register fields are ignored on write.
  /* verilator lint_off UNUSEDSIGNAL */
  push_reg_t                push_fields;
  mcs_reg_t                 mcs_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  oc_axil_write #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW)
  ) u_write (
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
      .write_addr    (aw_addr),
      .write_data    (w_data),
      .write_fire    (write_fire),
      .write_error   (write_error)
  );

  assign queue_full  = (cmd_reserved >= QueueCountW'(CmdDepth));
  assign lead_legal  = (w_data[LeadW-1:0] != '0) && (w_data[LeadW-1:0] <= LeadW'(LeadMax));
  assign push_fields = push_reg_t'(w_data);
  assign mcs_fields  = mcs_reg_t'(w_data);

  always_comb begin
    case (aw_addr)
      RegIrqStatus, RegIrqEnable, RegCmdArg0, RegCmdArg1, RegDeadline, RegMcsConfig,
      RegEsn0Init, RegRbdcTimeout, RegFcaMax, RegVbdcLimit:
      write_error = 1'b0;
      RegCmdPush: write_error = queue_full;
      RegLead, RegMinLead: write_error = !lead_legal;
      default: write_error = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Writable registers
  // ---------------------------------------------------------------------------
  logic [AxiDataW-1:0] cmd_arg0;
  logic [AxiDataW-1:0] cmd_arg1;
  logic [ NumIrqs-1:0] irq_enable;
  logic                write_ok;

  assign write_ok = write_fire & ~write_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_arg0   <= '0;
      cmd_arg1   <= '0;
      irq_enable <= '0;
      cfg        <= ConfigReset;
    end else if (write_ok) begin
      case (aw_addr)
        RegIrqEnable:   irq_enable <= w_data[NumIrqs-1:0];
        RegCmdArg0:     cmd_arg0 <= w_data;
        RegCmdArg1:     cmd_arg1 <= w_data;
        RegLead:        cfg.lead <= w_data[LeadW-1:0];
        RegMinLead:     cfg.min_lead <= w_data[LeadW-1:0];
        RegDeadline:    cfg.deadline <= w_data[DeadlineW-1:0];
        RegMcsConfig: begin
          cfg.margin       <= mcs_fields.margin;
          cfg.hyst_n       <= mcs_fields.hyst_n;
          cfg.smooth_shift <= mcs_fields.smooth_shift;
        end
        RegEsn0Init:    cfg.esn0_init <= signed'(w_data[Esn0W-1:0]);
        RegRbdcTimeout: cfg.rbdc_timeout <= w_data[TimeoutW-1:0];
        RegFcaMax:      cfg.fca_max <= w_data[BurstCountW-1:0];
        RegVbdcLimit:   cfg.vbdc_limit <= w_data[VbdcW-1:0];
        default:        ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Command push and reservation
  // ---------------------------------------------------------------------------
  logic push_hit;

  assign push_hit = write_fire && (aw_addr == RegCmdPush);
  assign cmd_push_valid = push_hit && !queue_full;
  assign cmd_overflow = push_hit && queue_full;
  assign cmd_push_data = '{
          tag: push_fields.tag,
          opcode: push_fields.opcode,
          arg0: cmd_arg0,
          arg1: cmd_arg1
      };

  // A reservation lasts from the push until software reads the response.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_reserved <= '0;
    end else begin
      cmd_reserved <= cmd_reserved
                    + QueueCountW'(cmd_push_valid && cmd_push_ready)
                    - QueueCountW'(resp_pop_valid && resp_pop_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [NumIrqs-1:0] irq_sticky;
  logic [NumIrqs-1:0] irq_clear;
  logic [NumIrqs-1:0] irq_status;

  assign irq_clear = (write_ok && aw_addr == RegIrqStatus) ? w_data[NumIrqs-1:0] : '0;

  always_comb begin
    irq_status              = irq_sticky;
    irq_status[IrqResponse] = resp_pop_valid;
  end

  // A cause that arrives in the cycle of its clear stays set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_sticky <= '0;
      irq        <= 1'b0;
    end else begin
      irq_sticky <= (irq_sticky & ~irq_clear) | irq_events;
      irq        <= |(irq_status & irq_enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Plan activity
  // ---------------------------------------------------------------------------
  logic plan_active;
  logic hold_q;

  // Hold is registered here so that it rises in the same cycle as plan_active.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_active <= 1'b0;
    end else if (swap_req) begin
      plan_active <= 1'b1;
    end else if (plan_done) begin
      plan_active <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic        [        AxiAddrW-1:0]             ar_addr;
  logic                                           read_fire;
  logic        [        AxiDataW-1:0]             read_data;
  logic                                           read_error;
  logic                                           counter_hit;
  logic        [   CounterIndexW-1:0]             counter_index;
  status_reg_t                                    status_fields;
  resp_reg_t                                      resp_fields;
  mcs_reg_t                                       mcs_view;
  commit_reg_t                                    commit_view;

  // Index values past the last counter read zero.
  logic        [2**CounterIndexW-1:0][CountW-1:0] counter_view;

  always_comb begin
    counter_view = '0;
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_view[i] = counters[i];
    end
  end

  oc_axil_read #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .read_addr     (ar_addr),
      .read_fire     (read_fire),
      .read_data     (read_data),
      .read_error    (read_error)
  );

  // A read of RESP pops the queue in the cycle its data is captured.
  assign resp_pop_ready = read_fire && (ar_addr == RegResp);

  assign counter_index = ar_addr[CounterIndexW+1:2];
  assign counter_hit = (ar_addr[AxiAddrW-1:CounterPageLsb] == CounterPage)
                    && (ar_addr[1:0] == 2'b00)
                    && (counter_index < CounterIndexW'(NumCounters));

  assign status_fields = '{
          reserved: '0,
          commit_pending: commit_pending,
          hold: hold_q,
          plan_active: plan_active,
          time_valid: time_valid,
          init_done: init_done
      };

  assign resp_fields = '{
          valid: resp_pop_valid,
          reserved: '0,
          tag: resp_pop_valid ? resp_pop_data.tag : '0,
          opcode: resp_pop_valid ? resp_pop_data.opcode : OpNop,
          code: resp_pop_valid ? resp_pop_data.code : RcOk
      };

  assign mcs_view = '{
          reserved: '0,
          smooth_shift: cfg.smooth_shift,
          hyst_n: cfg.hyst_n,
          margin: cfg.margin
      };

  assign commit_view = '{pending: commit_pending, reserved: '0, sf: commit_sf};

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (ar_addr)
      RegId:          read_data = IdValue;
      RegStatus:      read_data = status_fields;
      RegIrqStatus:   read_data = AxiDataW'(irq_status);
      RegIrqEnable:   read_data = AxiDataW'(irq_enable);
      RegCmdArg0:     read_data = cmd_arg0;
      RegCmdArg1:     read_data = cmd_arg1;
      RegCmdPush:     read_data = '0;
      RegCmdFree:     read_data = AxiDataW'(QueueCountW'(CmdDepth) - cmd_reserved);
      RegResp:        read_data = resp_fields;
      RegRespCount:   read_data = AxiDataW'(resp_count);
      RegLead:        read_data = AxiDataW'(cfg.lead);
      RegMinLead:     read_data = AxiDataW'(cfg.min_lead);
      RegDeadline:    read_data = AxiDataW'(cfg.deadline);
      RegMcsConfig:   read_data = mcs_view;
      RegEsn0Init:    read_data = AxiDataW'(unsigned'(cfg.esn0_init));
      RegRbdcTimeout: read_data = AxiDataW'(cfg.rbdc_timeout);
      RegFcaMax:      read_data = AxiDataW'(cfg.fca_max);
      RegVbdcLimit:   read_data = AxiDataW'(cfg.vbdc_limit);
      RegCurrentSf:   read_data = AxiDataW'(current_sf);
      RegNextTarget:  read_data = AxiDataW'(next_target);
      RegEpoch:       read_data = AxiDataW'(epoch);
      RegCommitSf:    read_data = commit_view;
      default: begin
        if (counter_hit) begin
          read_data = counter_view[counter_index];
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

endmodule
