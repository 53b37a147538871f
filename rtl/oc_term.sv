// =============================================================================
// oc_term.sv : terminal store, ingest and scan service
// =============================================================================

module oc_term
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                [IngestW-1:0] s_ingest_tdata,
    input  logic                              s_ingest_tvalid,
    output logic                              s_ingest_tready,
           oc_termcmd_if.term                 termcmd,
           oc_esn0_if.term                    esn0,
           oc_scan_if.term                    scan,
           oc_plan_ctrl_if.term               plan,
           oc_tables_if.user                  tables,
           oc_event_if.term                   events
);

  // ---------------------------------------------------------------------------
  // Sizes and records
  // ---------------------------------------------------------------------------
  localparam int unsigned TermAddrW = $clog2(Terminals);
  localparam int unsigned Rows = Terminals / 2;
  localparam int unsigned RowAddrW = TermAddrW - 1;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam int unsigned History = 2;
  localparam int unsigned Esn0ClassLsb = 16;
  localparam class_t MaxClass = class_t'(NumClasses - 1);

  typedef logic [TermAddrW-1:0] term_addr_t;
  typedef logic [RowAddrW-1:0] row_addr_t;
  typedef logic [CreditW-1:0] credit_t;

  typedef struct packed {
    logic       present;
    logic       leaving;
    logic       live;
    logic [4:0] reserved;
    vbdc_t      backlog;
  } record_t;

  typedef record_t [1:0] record_row_t;

  typedef struct packed {
    group_t group;
    class_t class_min;
    rate_t  cra_kbps;
    rate_t  rbdc_max_kbps;
  } profile_t;

  typedef struct packed {
    rate_t rate;
    sf_t   stamp;
  } request_t;

  typedef struct packed {
    logic [15:0] pad;
    vbdc_t       bytes;
  } bytes_arg_t;

  typedef struct packed {
    logic [24:0] pad;
    class_t      report_class;
    esn0_t       value;
  } esn0_arg_t;

  typedef union packed {
    profile_t   profile;
    request_t   request;
    bytes_arg_t vbdc;
    bytes_arg_t settle;
    esn0_arg_t  esn0;
  } arg_t;

  typedef enum logic [2:0] {
    KindDrop   = 3'd0,
    KindRbdc   = 3'd1,
    KindVbdc   = 3'd2,
    KindEsn0   = 3'd3,
    KindLogon  = 3'd4,
    KindLogoff = 3'd5,
    KindScan   = 3'd6
  } kind_e;

  typedef struct packed {
    kind_e kind;
    tid_t  tid;
    logic  in_range;
    logic  writes;
    logic  esn0_credit;
    arg_t  arg;
  } op_t;

  typedef struct packed {
    logic   init;
    tid_t   tid;
    class_t report_class;
    esn0_t  value;
  } esn0_entry_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Sweep and credits
  logic                      init_done;
  row_addr_t                 sweep_row;
  credit_t                   esn0_reserved;
  credit_t                   snap_reserved;
  logic                      esn0_room;
  logic                      snap_room;
  logic                      esn0_pop;
  logic                      snap_pop;
  credit_t                   esn0_returned;
  sf_t                       scan_sf;

  // Accept
  // The reserved bits of an ingest message are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ingest_msg_t               message;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      ready_base;
  logic                      ingest_open;
  logic                      take_command;
  logic                      take_scan;
  logic                      take_ingest;
  logic                      take_esn0_credit;
  tid_t                      accept_tid;
  logic                      accept_in_range;
  op_t                       accept_op;
  logic                      nonscan_busy;

  // Pipeline
  logic                      issue_valid;
  logic                      fetch_valid;
  logic                      merge_valid;
  logic                      update_valid;
  op_t                       issue_op;
  op_t                       fetch_op;
  op_t                       merge_op;
  op_t                       update_op;
  row_addr_t                 issue_row;
  row_addr_t                 merge_row;
  row_addr_t                 update_row;
  term_addr_t                issue_addr;

  // Storage
  logic                      state_we;
  row_addr_t                 state_waddr;
  record_row_t               state_wdata;
  record_row_t               state_rdata;
  logic                      param_read;
  profile_t                  profile_rdata;
  request_t                  request_rdata;

  // Merge
  record_row_t               merge_ram_row;
  profile_t                  merge_profile;
  request_t                  merge_request;
  record_row_t               merge_row_data;
  logic                      merge_same_row;
  sf_t                       merge_age;
  logic                      merge_rate_capped;

  // Update
  record_t                   update_record;
  record_t                   update_partner;
  vbdc_t                     update_limit;
  vbdc_t                     update_headroom;
  vbdc_clip_t                update_excess;
  logic                      update_bytes_over;
  logic                      update_fresh;
  rate_t                     update_rbdc_kbps;
  group_t                    update_group;
  class_t                    update_class_min;
  rate_t                     update_cra_kbps;
  record_t                   next_record;
  record_row_t               next_row;
  logic                      active;
  logic                      update_command;
  logic                      over_limit;
  vbdc_t                     backlog_sum;
  vbdc_clip_t                clipped_bytes;
  logic                      above_settle;
  vbdc_t                     settled;
  logic                      ingest_drop;
  logic                      clip;
  logic                      discard;
  logic                      esn0_push;
  logic                      profile_write;
  logic                      request_write;
  result_e                   code;
  esn0_entry_t               esn0_entry;
  logic                      snap_present;
  snapshot_t                 snapshot;

  // Write
  logic                      write_valid;
  row_addr_t                 write_row;
  record_row_t               write_data;
  logic                      write_drop;
  logic                      write_clip;
  vbdc_clip_t                write_clip_bytes;
  logic                      write_discard;
  vbdc_t                     write_discard_bytes;
  logic                      write_response;
  result_e                   write_code;
  logic                      write_esn0_push;
  logic                      write_esn0_release;
  esn0_entry_t               write_esn0_entry;
  logic                      write_snap_push;
  snapshot_t                 write_snapshot;
  logic                      write_profile;
  profile_t                  write_profile_data;
  logic                      write_request;
  request_t                  write_request_data;
  term_addr_t                write_addr;
  logic        [History-1:0] history_valid;
  row_addr_t   [History-1:0] history_row;
  record_row_t [History-1:0] history_data;

  // Output queues
  esn0_entry_t               esn0_head;

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      sweep_row <= '0;
    end else if (!init_done) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == row_addr_t'(Rows - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign termcmd.init_done = init_done;

  // ---------------------------------------------------------------------------
  // Plan superframe
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_sf <= '0;
    end else if (plan.start) begin
      scan_sf <= plan.current_sf;
    end
  end

  // ---------------------------------------------------------------------------
  // Accept
  // ---------------------------------------------------------------------------
  // Commands go first, then scan requests, then ingest. A scan request waits
  // until no other operation is in flight, because ingest and logon write the
  // one-port parameter RAMs that the scan reads.
  assign message           = ingest_msg_t'(s_ingest_tdata);
  assign ready_base        = rst_n && init_done;
  assign esn0_room         = (esn0_reserved < credit_t'(QueueDepth));
  assign snap_room         = (snap_reserved < credit_t'(QueueDepth));

  assign ingest_open       = ready_base && esn0_room && !plan.hold;

  assign termcmd.req_ready = ready_base && esn0_room;
  assign scan.req_ready    = ready_base && snap_room && !nonscan_busy && !termcmd.req_valid;
  assign s_ingest_tready   = ingest_open && !termcmd.req_valid && !scan.req_valid;

  assign take_command      = termcmd.req_valid && termcmd.req_ready;
  assign take_scan         = scan.req_valid && scan.req_ready;
  assign take_ingest       = s_ingest_tvalid && s_ingest_tready;
  assign take_esn0_credit  = (take_command || take_ingest) && accept_op.esn0_credit;

  always_comb begin
    if (take_command) begin
      accept_tid = termcmd.req_tid;
    end else if (take_scan) begin
      accept_tid = scan.req.tid;
    end else begin
      accept_tid = message.tid;
    end
  end

  if (Terminals < (1 << TidW)) begin : g_range
    assign accept_in_range = (accept_tid < tid_t'(Terminals));
  end else begin : g_full_range
    assign accept_in_range = 1'b1;
  end

  // Decode
  always_comb begin
    accept_op          = '0;
    accept_op.tid      = accept_tid;
    accept_op.in_range = accept_in_range;

    if (take_command) begin
      accept_op.kind = termcmd.req_logon ? KindLogon : KindLogoff;
      if (termcmd.req_logon && (termcmd.req_class_min > MaxClass)) begin
        accept_op.in_range = 1'b0;
      end
      accept_op.writes                    = accept_op.in_range;
      accept_op.esn0_credit               = termcmd.req_logon && accept_op.in_range;
      accept_op.arg.profile.group         = termcmd.req_group;
      accept_op.arg.profile.class_min     = termcmd.req_class_min;
      accept_op.arg.profile.cra_kbps      = termcmd.req_cra_kbps;
      accept_op.arg.profile.rbdc_max_kbps = termcmd.req_rbdc_max_kbps;

    end else if (take_scan) begin
      accept_op.kind             = KindScan;
      accept_op.writes           = accept_in_range;
      accept_op.arg.settle.bytes = scan.req.settle_bytes;

    end else begin
      case (message.msg_type)
        MsgRbdc: begin
          accept_op.kind              = KindRbdc;
          accept_op.arg.request.rate  = message.value[RateW-1:0];
          accept_op.arg.request.stamp = plan.current_sf;
        end
        MsgVbdc: begin
          accept_op.kind           = KindVbdc;
          accept_op.arg.vbdc.bytes = message.value[VbdcW-1:0];
        end
        MsgEsn0: begin
          if (message.value[Esn0ClassLsb+:ClassW] <= MaxClass) begin
            accept_op.kind = KindEsn0;
          end
          accept_op.arg.esn0.report_class = message.value[Esn0ClassLsb+:ClassW];
          accept_op.arg.esn0.value        = message.value[Esn0W-1:0];
        end
        default: accept_op.kind = KindDrop;
      endcase
      if (!accept_in_range) begin
        accept_op.kind = KindDrop;
      end
      accept_op.writes      = (accept_op.kind == KindRbdc) || (accept_op.kind == KindVbdc);
      accept_op.esn0_credit = (accept_op.kind == KindEsn0);
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  // The pipeline never stalls. Output room is reserved by credits at accept.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid  <= 1'b0;
      fetch_valid  <= 1'b0;
      merge_valid  <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      issue_valid  <= take_command || take_scan || take_ingest;
      fetch_valid  <= issue_valid;
      merge_valid  <= fetch_valid;
      update_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    issue_op  <= accept_op;
    fetch_op  <= issue_op;
    merge_op  <= fetch_op;
    update_op <= merge_op;
  end

  assign issue_addr = issue_op.tid[TermAddrW-1:0];
  assign issue_row = issue_op.tid[TermAddrW-1:1];
  assign merge_row = merge_op.tid[TermAddrW-1:1];
  assign update_row = update_op.tid[TermAddrW-1:1];

  assign nonscan_busy = (issue_valid && (issue_op.kind != KindScan)) ||
      (fetch_valid && (fetch_op.kind != KindScan)) ||
      (merge_valid && (merge_op.kind != KindScan)) ||
      (update_valid && (update_op.kind != KindScan));

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // State rows
  assign state_we = !init_done || write_valid;
  assign state_waddr = init_done ? write_row : sweep_row;
  assign state_wdata = init_done ? write_data : '0;

  oc_ram_1r1w #(
      .Depth(Rows),
      .Width($bits(record_row_t))
  ) u_state (
      .clk  (clk),
      .re   (issue_valid),
      .raddr(issue_row),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata)
  );

  // Logon profile and RBDC request
  assign param_read = issue_valid && (issue_op.kind == KindScan);

  oc_ram_1rw #(
      .Depth(Terminals),
      .Width($bits(profile_t))
  ) u_profile (
      .clk  (clk),
      .en   (param_read || write_profile),
      .we   (write_profile),
      .addr (write_profile ? write_addr : issue_addr),
      .wdata(write_profile_data),
      .rdata(profile_rdata)
  );

  oc_ram_1rw #(
      .Depth(Terminals),
      .Width($bits(request_t))
  ) u_request (
      .clk  (clk),
      .en   (param_read || write_request),
      .we   (write_request),
      .addr (write_request ? write_addr : issue_addr),
      .wdata(write_request_data),
      .rdata(request_rdata)
  );

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  // RAM outputs are registered before any logic, which gives the two-cycle
  // read. The row is then patched with the writes its read missed.
  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      merge_ram_row <= state_rdata;
      merge_profile <= profile_rdata;
      merge_request <= request_rdata;
    end
  end

  // Writes issued up to two cycles before this one were missed by the read.
  // The row of the operation ahead is taken from the update stage before it
  // is written, so the update stage starts its backlog add from a register.
  assign merge_same_row = update_valid && update_op.writes && (update_row == merge_row);

  always_comb begin
    merge_row_data = merge_ram_row;
    for (int age = History - 1; age >= 0; age--) begin
      if (history_valid[age] && (history_row[age] == merge_row)) begin
        merge_row_data = history_data[age];
      end
    end
    if (write_valid && (write_row == merge_row)) begin
      merge_row_data = write_data;
    end
    if (merge_same_row) begin
      merge_row_data = next_row;
    end
  end

  assign merge_age         = scan_sf - merge_request.stamp;
  assign merge_rate_capped = (merge_request.rate > merge_profile.rbdc_max_kbps);

  always_ff @(posedge clk) begin
    update_record     <= merge_row_data[merge_op.tid[0]];
    update_partner    <= merge_row_data[!merge_op.tid[0]];
    update_limit      <= tables.cfg.vbdc_limit;
    update_headroom   <= tables.cfg.vbdc_limit - merge_op.arg.vbdc.bytes;
    update_excess     <= {1'b0, merge_op.arg.vbdc.bytes} - {1'b0, tables.cfg.vbdc_limit};
    update_bytes_over <= (merge_op.arg.vbdc.bytes > tables.cfg.vbdc_limit);
    update_fresh      <= (merge_age < sf_t'(tables.cfg.rbdc_timeout));
    update_rbdc_kbps  <= merge_rate_capped ? merge_profile.rbdc_max_kbps : merge_request.rate;
    update_group      <= merge_profile.group;
    update_class_min  <= merge_profile.class_min;
    update_cra_kbps   <= merge_profile.cra_kbps;
  end

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  assign active = update_record.present && !update_record.leaving;
  assign update_command = (update_op.kind == KindLogon) || (update_op.kind == KindLogoff);

  // Arithmetic
  assign backlog_sum = update_record.backlog + update_op.arg.vbdc.bytes;
  assign over_limit = update_bytes_over || (update_record.backlog > update_headroom);

  // The excess wraps below zero when the message alone is under the limit.
  // Its sum with the backlog is exact whenever the record clips.
  assign clipped_bytes = vbdc_clip_t'(update_record.backlog) + update_excess;

  assign above_settle = (update_record.backlog > update_op.arg.settle.bytes);
  assign settled = above_settle ? update_record.backlog - update_op.arg.settle.bytes : '0;

  // Record and results
  always_comb begin
    next_record   = update_record;
    ingest_drop   = 1'b0;
    clip          = 1'b0;
    discard       = 1'b0;
    esn0_push     = 1'b0;
    profile_write = 1'b0;
    request_write = 1'b0;
    code          = RcOk;
    snap_present  = 1'b0;

    unique case (update_op.kind)
      KindRbdc: begin
        ingest_drop   = !active;
        request_write = active;
        if (active) begin
          next_record.live = 1'b1;
        end
      end

      KindVbdc: begin
        ingest_drop = !active;
        clip        = active && over_limit;
        if (active) begin
          next_record.backlog = over_limit ? update_limit : backlog_sum;
        end
      end

      KindEsn0: begin
        ingest_drop = !active;
        esn0_push   = active;
      end

      KindLogon: begin
        if (!update_op.in_range) begin
          code = RcRange;
        end else if (update_record.present || update_record.leaving) begin
          code = RcTidBusy;
        end else begin
          next_record         = '0;
          next_record.present = 1'b1;
          profile_write       = 1'b1;
          esn0_push           = 1'b1;
        end
      end

      KindLogoff: begin
        if (!update_op.in_range) begin
          code = RcRange;
        end else if (!active) begin
          code = RcTidAbsent;
        end else begin
          next_record.leaving = 1'b1;
        end
      end

      KindScan: begin
        if (update_op.in_range && update_record.present) begin
          if (update_record.leaving) begin
            next_record = '0;
            discard     = above_settle;
          end else begin
            next_record.backlog = settled;
            next_record.live    = update_record.live && update_fresh;
            snap_present        = 1'b1;
          end
        end
      end

      default: ingest_drop = 1'b1;
    endcase
  end

  always_comb begin
    esn0_entry     = '0;
    esn0_entry.tid = update_op.tid;
    if (update_op.kind == KindLogon) begin
      esn0_entry.init = 1'b1;
    end else begin
      esn0_entry.report_class = update_op.arg.esn0.report_class;
      esn0_entry.value        = update_op.arg.esn0.value;
    end

    next_row                   = {2{update_partner}};
    next_row[update_op.tid[0]] = next_record;

    snapshot                   = '0;
    snapshot.tid               = update_op.tid;
    snapshot.present           = snap_present;
    if (snap_present) begin
      snapshot.group      = update_group;
      snapshot.class_min  = update_class_min;
      snapshot.cra_kbps   = update_cra_kbps;
      snapshot.rbdc_kbps  = (update_record.live && update_fresh) ? update_rbdc_kbps : '0;
      snapshot.vbdc_bytes = settled;
    end
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid        <= 1'b0;
      write_drop         <= 1'b0;
      write_clip         <= 1'b0;
      write_discard      <= 1'b0;
      write_response     <= 1'b0;
      write_esn0_push    <= 1'b0;
      write_esn0_release <= 1'b0;
      write_snap_push    <= 1'b0;
      write_profile      <= 1'b0;
      write_request      <= 1'b0;
      history_valid      <= '0;
    end else begin
      write_valid        <= update_valid && update_op.writes;
      write_drop         <= update_valid && ingest_drop;
      write_clip         <= update_valid && clip;
      write_discard      <= update_valid && discard;
      write_response     <= update_valid && update_command;
      write_esn0_push    <= update_valid && esn0_push;
      write_esn0_release <= update_valid && update_op.esn0_credit && !esn0_push;
      write_snap_push    <= update_valid && (update_op.kind == KindScan);
      write_profile      <= update_valid && profile_write;
      write_request      <= update_valid && request_write;
      history_valid      <= {history_valid[History-2:0], write_valid};
    end
  end

  always_ff @(posedge clk) begin
    write_row           <= update_row;
    write_data          <= next_row;
    write_addr          <= update_op.tid[TermAddrW-1:0];
    write_clip_bytes    <= clipped_bytes;
    write_discard_bytes <= settled;
    write_code          <= code;
    write_snapshot      <= snapshot;
    write_profile_data  <= update_op.arg.profile;
    write_request_data  <= update_op.arg.request;

    write_esn0_entry    <= esn0_entry;

    history_row         <= {history_row[History-2:0], write_row};
    history_data        <= {history_data[History-2:0], write_data};
  end

  // ---------------------------------------------------------------------------
  // Results and events
  // ---------------------------------------------------------------------------
  assign termcmd.rsp_valid = write_response;
  assign termcmd.rsp_code = write_code;

  assign events.ingest_dropped = write_drop;
  assign events.vbdc_clipped = write_clip;
  assign events.vbdc_clipped_bytes = write_clip_bytes;
  assign events.vbdc_discarded = write_discard;
  assign events.vbdc_discarded_bytes = write_discard_bytes;

  assign plan.term_drained = plan.hold && init_done && !nonscan_busy && !termcmd.req_valid &&
      (esn0_reserved == '0);

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  // Credits count queue entries plus operations in flight that may push, so
  // a push always finds room. Es/N0 credits of dropped reports come back
  // at the write stage.
  assign esn0_pop = esn0.valid && esn0.ready;
  assign snap_pop = scan.snap_valid && scan.snap_ready;
  assign esn0_returned = credit_t'(write_esn0_release) + credit_t'(esn0_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      esn0_reserved <= '0;
      snap_reserved <= '0;
    end else begin
      esn0_reserved <= esn0_reserved + credit_t'(take_esn0_credit) - esn0_returned;
      snap_reserved <= snap_reserved + credit_t'(take_scan) - credit_t'(snap_pop);
    end
  end

  // Credits keep both queues from filling, so in_ready and count are unused
  /* verilator lint_off PINCONNECTEMPTY */
  oc_fifo #(
      .Width($bits(esn0_entry_t)),
      .Depth(QueueDepth)
  ) u_esn0_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_esn0_push),
      .in_ready (),
      .in_data  (write_esn0_entry),
      .out_valid(esn0.valid),
      .out_ready(esn0.ready),
      .out_data (esn0_head),
      .count    ()
  );

  oc_fifo #(
      .Width($bits(snapshot_t)),
      .Depth(QueueDepth)
  ) u_snap_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_snap_push),
      .in_ready (),
      .in_data  (write_snapshot),
      .out_valid(scan.snap_valid),
      .out_ready(scan.snap_ready),
      .out_data (scan.snap),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign esn0.init         = esn0_head.init;
  assign esn0.tid          = esn0_head.tid;
  assign esn0.report_class = esn0_head.report_class;
  assign esn0.value        = esn0_head.value;

endmodule
