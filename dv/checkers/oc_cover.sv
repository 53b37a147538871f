// =============================================================================
// oc_cover.sv : test plan cover points of the scheduler
// =============================================================================

module oc_cover
  import oc_pkg::*;
(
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

    // Streams
    input logic [IngestW-1:0] s_ingest_tdata,
    input logic               s_ingest_tvalid,
    input logic               s_ingest_tready,
    input logic [  PlanW-1:0] m_plan_tdata,
    input logic               m_plan_tvalid,
    input logic               m_plan_tready,
    input logic               m_plan_tlast,
    input logic [  ListW-1:0] m_list_tdata,
    input logic               m_list_tvalid,
    input logic               m_list_tready,
    input logic               m_list_tlast,

    // Hub time and interrupt
    input logic           hub_tick,
    input logic           hub_sf_sync,
    input logic [SfW-1:0] hub_sf_number,
    input logic           irq,

    // Unit interfaces
    oc_tables_if    tables,
    oc_commit_if    commit,
    oc_termcmd_if   termcmd,
    oc_esn0_if      esn0,
    oc_scan_if      scan,
    oc_burst_if     burst,
    oc_plan_ctrl_if plan,
    oc_event_if     events
);

  localparam logic [1:0] RespSlvErr = 2'b10;

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  logic                   aw_take;
  logic                   w_take;
  logic                   b_take;
  logic                   ar_take;
  logic                   r_take;
  logic                   aw_seen;
  logic                   w_seen;
  logic    [AxiAddrW-1:0] write_addr;
  logic    [AxiDataW-1:0] write_data;
  logic    [AxiAddrW-1:0] read_addr;
  logic    [AxiAddrW-1:0] push_addr;
  logic    [AxiDataW-1:0] push_data;
  logic                   write_complete;
  logic                   push_complete;
  opcode_e                push_opcode;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seen    <= 1'b0;
      w_seen     <= 1'b0;
      write_addr <= '0;
      write_data <= '0;
      read_addr  <= '0;
    end else begin
      if (aw_take) begin
        aw_seen    <= 1'b1;
        write_addr <= s_axil_awaddr;
      end
      if (w_take) begin
        w_seen     <= 1'b1;
        write_data <= s_axil_wdata;
      end
      if (b_take) begin
        aw_seen <= 1'b0;
        w_seen  <= 1'b0;
      end
      if (ar_take) begin
        read_addr <= s_axil_araddr;
      end
    end
  end

  // The write takes effect in the cycle that completes the address and data pair
  assign push_addr      = aw_take ? s_axil_awaddr : write_addr;
  assign push_data      = w_take ? s_axil_wdata : write_data;
  assign write_complete = (aw_take && (w_take || w_seen)) || (w_take && aw_seen);
  assign push_complete  = write_complete && (push_addr == RegCmdPush);
  assign push_opcode    = opcode_e'(push_data[3:0]);

  // Responses popped from RESP
  logic      resp_read;
  response_t response;

  assign resp_read = r_take && (read_addr == RegResp) && s_axil_rdata[31];
  assign response  = response_t'(s_axil_rdata[15:0]);

  // ---------------------------------------------------------------------------
  // Plan state
  // ---------------------------------------------------------------------------
  logic   rst_n_q;
  logic   plan_tvalid_q;
  logic   start_q;
  logic   irq_q;
  logic   time_valid_q;
  logic   plan_busy;
  logic   scan_busy;
  logic   cra_busy;
  epoch_t epoch_q;

  // The first reset is not counted, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic   released = 1'b0;

  always_ff @(posedge clk) begin
    released <= released || rst_n;
  end
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    rst_n_q       <= rst_n;
    plan_tvalid_q <= m_plan_tvalid;
    if (!rst_n) begin
      start_q      <= 1'b0;
      irq_q        <= 1'b0;
      time_valid_q <= 1'b0;
      plan_busy    <= 1'b0;
      scan_busy    <= 1'b0;
      cra_busy     <= 1'b0;
      epoch_q      <= '0;
    end else begin
      start_q      <= plan.start;
      irq_q        <= irq;
      time_valid_q <= commit.time_valid;
      epoch_q      <= tables.epoch;
      if (plan.start) begin
        plan_busy <= 1'b1;
      end else if (plan.done) begin
        plan_busy <= 1'b0;
      end
      if (plan.compute) begin
        scan_busy <= 1'b1;
      end else if (plan.scan_done) begin
        scan_busy <= 1'b0;
      end
      if (plan.scan_done) begin
        cra_busy <= 1'b1;
      end else if (plan.cra_done) begin
        cra_busy <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hub syncs
  // ---------------------------------------------------------------------------
  localparam int unsigned TickCountW = $clog2(NumUnits + 1);

  logic [TickCountW-1:0] ticks_since_sync;
  logic                  sync_seen;
  sf_t                   last_sync_number;
  logic                  realign_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticks_since_sync <= '0;
      sync_seen        <= 1'b0;
      last_sync_number <= '0;
    end else if (hub_sf_sync) begin
      ticks_since_sync <= '0;
      sync_seen        <= 1'b1;
      last_sync_number <= hub_sf_number;
    end else if (hub_tick && ticks_since_sync != TickCountW'(NumUnits)) begin
      ticks_since_sync <= ticks_since_sync + 1'b1;
    end
  end

  // Second sync of a pair that agrees with itself but not with the count
  assign realign_pair = hub_sf_sync && hub_tick && sync_seen && commit.time_valid &&
      (ticks_since_sync == TickCountW'(NumUnits - 1)) &&
      (hub_sf_number == last_sync_number + 1'b1) && (hub_sf_number != plan.current_sf + 1'b1);

  // ---------------------------------------------------------------------------
  // Ingest
  // ---------------------------------------------------------------------------
  ingest_msg_t message;
  logic        ingest_take;
  logic        ingest_take_q;
  tid_t        ingest_tid_q;

  assign message     = ingest_msg_t'(s_ingest_tdata);
  assign ingest_take = s_ingest_tvalid && s_ingest_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingest_take_q <= 1'b0;
      ingest_tid_q  <= '0;
    end else begin
      ingest_take_q <= ingest_take;
      ingest_tid_q  <= message.tid;
    end
  end

  // Es/N0 report referred to class 0 before saturation
  logic                  esn0_report;
  class_t                esn0_class;
  esn0_t                 esn0_offset;
  logic signed [Esn0W:0] esn0_referred;

  assign esn0_report   = esn0.valid && esn0.ready && !esn0.init;
  assign esn0_class    = (esn0.report_class < class_t'(NumClasses)) ? esn0.report_class : '0;
  assign esn0_offset   = ClassOffsetQ4[esn0_class];
  assign esn0_referred = $signed({esn0.value[Esn0W-1], esn0.value}) - $signed({1'b0, esn0_offset});

  // ---------------------------------------------------------------------------
  // Burst requests and results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t   tid;
    class_t burst_class;
    unit_t  target;
  } burst_open_t;

  burst_open_t burst_queue    [$];
  burst_open_t burst_request;
  burst_open_t burst_current;
  logic        burst_take;
  logic        fit_wrapped;
  logic        class_fallback;
  logic        nofit_valid;
  tid_t        nofit_tid;
  class_t      nofit_class;

  assign burst_take    = burst.req_valid && burst.req_ready;
  assign burst_request = {burst.req.tid, burst.req.burst_class, burst.req.target};

  always_comb begin
    if (burst_queue.size() != 0) begin
      burst_current = burst_queue[0];
    end else begin
      burst_current = burst_request;
    end
  end

  assign fit_wrapped = burst.rsp_valid && burst.rsp.fit && (burst.rsp.start < burst_current.target);
  assign class_fallback = burst_take && nofit_valid && (burst.req.tid == nofit_tid) &&
      (burst.req.burst_class > nofit_class);

  // Queue methods are blocking, so this block is not an always_ff
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_queue.delete();
      nofit_valid <= 1'b0;
      nofit_tid   <= '0;
      nofit_class <= '0;
    end else begin
      if (burst_take) begin
        burst_queue.push_back(burst_request);
      end
      if (burst.rsp_valid) begin
        void'(burst_queue.pop_front());
        nofit_valid <= !burst.rsp.fit;
        nofit_tid   <= burst_current.tid;
        nofit_class <= burst_current.burst_class;
      end
      if (plan.start) begin
        nofit_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  plan_header_t plan_header;
  plan_record_t plan_record;
  list_header_t list_header;
  logic         plan_header_take;
  logic         plan_record_take;
  logic         list_header_take;

  assign plan_header      = plan_header_t'(m_plan_tdata);
  assign plan_record      = plan_record_t'(m_plan_tdata);
  assign list_header      = list_header_t'(m_list_tdata);
  assign plan_header_take = m_plan_tvalid && m_plan_tready && (plan_header.kind == KindHeader);
  assign plan_record_take = m_plan_tvalid && m_plan_tready && (plan_record.kind == KindRecord);
  assign list_header_take = m_list_tvalid && m_list_tready && (list_header.kind == KindHeader);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && !w_take && !w_seen);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_take && !aw_take && !aw_seen);

  c_aw_with_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && w_take);

  c_ingest_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) s_ingest_tvalid && !termcmd.init_done);

  c_ingest_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n) s_ingest_tvalid && plan.hold);

  c_ingest_same_tid :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingest_take && ingest_take_q && (message.tid == ingest_tid_q));

  c_plan_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_plan_tvalid && !m_plan_tready);

  c_list_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_list_tvalid && !m_list_tready);

  c_streams_apart :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_plan_tvalid && !m_plan_tready && m_list_tvalid && m_list_tready);

  // ---------------------------------------------------------------------------
  // Hub time
  // ---------------------------------------------------------------------------
  c_time_valid :
  cover property (@(posedge clk) disable iff (!rst_n) commit.time_valid && !time_valid_q);

  c_time_fault :
  cover property (@(posedge clk) disable iff (!rst_n) events.time_fault);

  c_sync_without_tick :
  cover property (@(posedge clk) disable iff (!rst_n)
      hub_sf_sync && !hub_tick && commit.time_valid);

  c_realign :
  cover property (@(posedge clk) disable iff (!rst_n) realign_pair);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  c_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && (s_axil_rresp == RespSlvErr));

  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && (s_axil_bresp == RespSlvErr));

  c_misaligned_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_take && (read_addr[1:0] != 2'b00) && (s_axil_rresp == RespSlvErr));

  c_lead_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_take && (write_addr == RegLead) && (s_axil_bresp == RespSlvErr));

  c_min_lead_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_take && (write_addr == RegMinLead) && (s_axil_bresp == RespSlvErr));

  c_lead_in_plan :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_complete && (push_addr == RegLead) && plan_busy);

  c_counter_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_take && (read_addr >= RegCntBase) && (s_axil_rresp != RespSlvErr));

  c_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) irq && !irq_q);

  c_irq_cleared :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_complete && (push_addr == RegIrqStatus) && (push_data[NumIrqs-1:0] != '0));

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  c_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_take && (write_addr == RegCmdPush) && (s_axil_bresp == RespSlvErr));

  c_resp_read_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_take && (read_addr == RegResp) && !s_axil_rdata[31]);

  c_push_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) push_complete && (plan.start || start_q));

  c_commit_before_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      resp_read && (response.opcode == OpCommit) && (response.code == RcOk) &&
      !commit.time_valid);

  c_epoch_step :
  cover property (@(posedge clk) disable iff (!rst_n) tables.epoch != epoch_q);

  c_logon_before_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_complete && (push_opcode == OpLogon) && !termcmd.init_done);

  c_logon_pushed_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_complete && ((push_opcode == OpLogon) || (push_opcode == OpLogoff)) && plan.hold);

  c_termcmd_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      termcmd.req_valid && termcmd.req_ready && plan.hold);

  c_logoff_in_plan :
  cover property (@(posedge clk) disable iff (!rst_n)
      termcmd.req_valid && termcmd.req_ready && !termcmd.req_logon && plan_busy && !plan.hold);

  // ---------------------------------------------------------------------------
  // Terminals and Es/N0
  // ---------------------------------------------------------------------------
  c_ingest_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) events.ingest_dropped);

  c_vbdc_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) events.vbdc_clipped);

  c_vbdc_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) events.vbdc_discarded);

  c_vbdc_settled :
  cover property (@(posedge clk) disable iff (!rst_n)
      scan.req_valid && scan.req_ready && (scan.req.settle_bytes != '0));

  c_rbdc_live :
  cover property (@(posedge clk) disable iff (!rst_n)
      scan.snap_valid && scan.snap_ready && scan.snap.present && (scan.snap.rbdc_kbps != '0));

  c_esn0_logon :
  cover property (@(posedge clk) disable iff (!rst_n) esn0.valid && esn0.ready && esn0.init);

  c_esn0_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      esn0_report && (esn0_referred < -(2 ** (Esn0W - 1))));

  c_no_usable_class :
  cover property (@(posedge clk) disable iff (!rst_n) events.no_usable_class);

  c_cra_capped :
  cover property (@(posedge clk) disable iff (!rst_n)
      scan.dem_valid && scan.dem_ready && (scan.dem.n_cra == '1));

  // ---------------------------------------------------------------------------
  // Plans
  // ---------------------------------------------------------------------------
  c_plan_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) events.plan_skipped);

  c_abort_in_scan :
  cover property (@(posedge clk) disable iff (!rst_n) plan.abort && scan_busy);

  c_abort_in_cra :
  cover property (@(posedge clk) disable iff (!rst_n) plan.abort && cra_busy);

  c_plan_cra_only :
  cover property (@(posedge clk) disable iff (!rst_n) events.plan_cra_only);

  c_banks_full :
  cover property (@(posedge clk) disable iff (!rst_n) plan.bank_free == '0);

  c_plan_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) events.plan_dropped);

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  c_seed_unit0 :
  cover property (@(posedge clk) disable iff (!rst_n) burst_take && burst.req.seed_unit0);

  c_no_fit :
  cover property (@(posedge clk) disable iff (!rst_n) burst.rsp_valid && !burst.rsp.fit);

  c_fit_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) fit_wrapped);

  c_class_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) class_fallback);

  c_covers_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      burst.rsp_valid && burst.rsp.fit && burst.rsp.covers_last);

  c_unplaced_cra :
  cover property (@(posedge clk) disable iff (!rst_n) events.unplaced[CatCra]);

  c_unplaced_cra_several :
  cover property (@(posedge clk) disable iff (!rst_n)
      events.unplaced[CatCra] && events.unplaced_bursts > burst_count_t'(1));

  c_unplaced_rbdc :
  cover property (@(posedge clk) disable iff (!rst_n) events.unplaced[CatRbdc]);

  c_unplaced_vbdc :
  cover property (@(posedge clk) disable iff (!rst_n) events.unplaced[CatVbdc]);

  c_unplaced_fca :
  cover property (@(posedge clk) disable iff (!rst_n) events.unplaced[CatFca]);

  // ---------------------------------------------------------------------------
  // Output streams
  // ---------------------------------------------------------------------------
  c_plan_empty :
  cover property (@(posedge clk) disable iff (!rst_n) plan_header_take && m_plan_tlast);

  c_plan_header_cra_only :
  cover property (@(posedge clk) disable iff (!rst_n) plan_header_take && plan_header.cra_only);

  c_record_rbdc :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_record_take && (plan_record.category == CatRbdc));

  c_record_vbdc :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_record_take && (plan_record.category == CatVbdc));

  c_record_fca :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_record_take && (plan_record.category == CatFca));

  c_vbdc_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) events.vbdc_dropped);

  c_list_empty :
  cover property (@(posedge clk) disable iff (!rst_n) list_header_take && m_list_tlast);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  c_reset_in_plan :
  cover property (@(posedge clk) released && !rst_n && rst_n_q && plan_busy);

  c_reset_in_emission :
  cover property (@(posedge clk) released && !rst_n && rst_n_q && plan_tvalid_q);

  c_access_after_reset :
  cover property (@(posedge clk) released && rst_n && !rst_n_q && aw_take && w_take && ar_take);

  // ---------------------------------------------------------------------------
  // Result codes
  // ---------------------------------------------------------------------------
  // Every value gets its own named property because a generate loop of cover
  // properties collapses into one point in the coverage database, and a
  // covergroup here stops Verilator from finding std::semaphore in later files.
  c_rc_ok :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcOk));

  c_rc_commit_late :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcCommitLate));

  c_rc_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      resp_read && (response.code == RcCommitPending));

  c_rc_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcCapacity));

  c_rc_range :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcRange));

  c_rc_tid_busy :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcTidBusy));

  c_rc_tid_absent :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcTidAbsent));

  c_rc_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) resp_read && (response.code == RcBadOpcode));

  // ---------------------------------------------------------------------------
  // Message types
  // ---------------------------------------------------------------------------
  c_msg_rbdc :
  cover property (@(posedge clk) disable iff (!rst_n) ingest_take && (message.msg_type == MsgRbdc));

  c_msg_vbdc :
  cover property (@(posedge clk) disable iff (!rst_n) ingest_take && (message.msg_type == MsgVbdc));

  c_msg_esn0 :
  cover property (@(posedge clk) disable iff (!rst_n) ingest_take && (message.msg_type == MsgEsn0));

  c_msg_unknown :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingest_take && !(message.msg_type inside {MsgRbdc, MsgVbdc, MsgEsn0}));

  c_msg_esn0_bad_class :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingest_take && (message.msg_type == MsgEsn0) && (message.value[18:16] >= 3'(NumClasses)));

  c_esn0_referred :
  cover property (@(posedge clk) disable iff (!rst_n) esn0_report && (esn0.report_class != '0));

  // ---------------------------------------------------------------------------
  // Preferred classes
  // ---------------------------------------------------------------------------
  logic   demand_take;
  class_t demand_class;

  assign demand_take  = scan.dem_valid && scan.dem_ready && scan.dem.present && !scan.dem.no_usable;
  assign demand_class = scan.dem.pref_class;

  c_pref_class0 :
  cover property (@(posedge clk) disable iff (!rst_n) demand_take && (demand_class == 3'd0));

  c_pref_class1 :
  cover property (@(posedge clk) disable iff (!rst_n) demand_take && (demand_class == 3'd1));

  c_pref_class2 :
  cover property (@(posedge clk) disable iff (!rst_n) demand_take && (demand_class == 3'd2));

  c_pref_class3 :
  cover property (@(posedge clk) disable iff (!rst_n) demand_take && (demand_class == 3'd3));

  c_pref_class4 :
  cover property (@(posedge clk) disable iff (!rst_n) demand_take && (demand_class == 3'd4));

  c_pref_class5 :
  cover property (@(posedge clk) disable iff (!rst_n) demand_take && (demand_class == 3'd5));

endmodule
