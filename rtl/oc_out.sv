// =============================================================================
// oc_out.sv : plan writer
// =============================================================================

module oc_out
  import oc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    output logic               [   PlanW-1:0] m_plan_tdata,
    output logic                              m_plan_tvalid,
    input  logic                              m_plan_tready,
    output logic                              m_plan_tlast,
    output logic               [   ListW-1:0] m_list_tdata,
    output logic               [CarrierW-1:0] m_list_tdest,
    output logic                              m_list_tvalid,
    input  logic                              m_list_tready,
    output logic                              m_list_tlast,
           oc_planwr_if.out                   planwr,
           oc_plan_ctrl_if.out                plan,
           oc_event_if.out                    events
);

  typedef enum logic [1:0] {
    BankFree  = 2'd0,
    BankFill  = 2'd1,
    BankReady = 2'd2
  } bank_state_e;

  localparam int unsigned NumStreams = 2;
  localparam int unsigned StreamPlan = 0;
  localparam int unsigned StreamList = 1;
  localparam int unsigned WordW = 64;
  localparam int unsigned Words = NumSlots / WordW;
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  logic                     begin_q;
  logic                     meta_bank_q;
  sf_t                      meta_sf_q;
  epoch_t                   meta_epoch_q;
  logic   [NumCarriers-1:0] meta_enable_q;
  class_t [NumCarriers-1:0] meta_class_q;
  logic                     write_q;
  slot_t                    write_slot_q;
  entry_t                   write_entry_q;
  logic                     fill_bank;
  logic                     write_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begin_q     <= 1'b0;
      write_q     <= 1'b0;
      meta_bank_q <= 1'b0;
      fill_bank   <= 1'b0;
    end else begin
      begin_q <= planwr.begin_plan;
      write_q <= planwr.wr_valid;
      if (planwr.begin_plan) begin
        meta_bank_q <= planwr.bank;
      end
      if (begin_q) begin
        fill_bank <= meta_bank_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (planwr.begin_plan) begin
      meta_sf_q     <= planwr.sf;
      meta_epoch_q  <= planwr.epoch;
      meta_enable_q <= planwr.carrier_enable;
      meta_class_q  <= planwr.carrier_class;
    end
    if (planwr.wr_valid) begin
      write_slot_q  <= planwr.wr_slot;
      write_entry_q <= planwr.wr_entry;
    end
  end

  assign write_bank = begin_q ? meta_bank_q : fill_bank;

  // ---------------------------------------------------------------------------
  // Bank states
  // ---------------------------------------------------------------------------
  bank_state_e [  NumBanks-1:0]               bank_state;
  logic        [  NumBanks-1:0]               bank_cra_only;
  logic        [  NumBanks-1:0]               decided;
  logic        [  NumBanks-1:0]               dropped;
  logic        [NumStreams-1:0][NumBanks-1:0] finished;
  logic        [  NumBanks-1:0]               release_bank;
  logic                                       head;
  logic                                       take_start;
  logic                                       take_ready;

  assign take_start = plan.start && (bank_state[plan.bank] == BankFree);
  assign take_ready = plan.ready && (bank_state[plan.ready_bank] == BankFill);

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      release_bank[bank] = (bank_state[bank] == BankReady) && finished[StreamPlan][bank] &&
          finished[StreamList][bank];
      plan.bank_free[bank] = (bank_state[bank] == BankFree);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream picks
  // ---------------------------------------------------------------------------
  // Each stream takes the oldest ready plan it has not finished. The first
  // stream to reach a plan decides for both whether it is emitted or dropped.
  logic [NumStreams-1:0] stream_active;
  logic [NumStreams-1:0] stream_bank;
  logic [NumStreams-1:0] stream_start;
  logic [NumStreams-1:0] stream_done;
  logic [NumStreams-1:0] stream_has;
  logic [NumStreams-1:0] stream_pick;
  logic [NumStreams-1:0] stream_idle;
  logic [NumStreams-1:0] wants_decision;
  logic [NumStreams-1:0] stream_go;
  logic [NumStreams-1:0] stream_skip;

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      logic head_open;
      logic other_open;
      head_open = (bank_state[head] == BankReady) && !finished[stream][head];
      other_open = (bank_state[!head] == BankReady) && !finished[stream][!head];
      stream_has[stream] = head_open || other_open;
      stream_pick[stream] = head_open ? head : !head;
      stream_idle[stream] = !stream_active[stream];
      wants_decision[stream] = stream_idle[stream] && stream_has[stream] &&
          !decided[stream_pick[stream]];
      stream_go[stream] = stream_idle[stream] && stream_has[stream] &&
          decided[stream_pick[stream]] && !dropped[stream_pick[stream]];
      stream_skip[stream] = stream_idle[stream] && stream_has[stream] &&
          decided[stream_pick[stream]] && dropped[stream_pick[stream]];
    end
  end

  // ---------------------------------------------------------------------------
  // Late check
  // ---------------------------------------------------------------------------
  logic        decide;
  logic        decide_bank;
  logic        decide_drop;
  slot_count_t decide_records;
  vbdc_t       decide_vbdc;

  assign decide = |wants_decision;
  assign decide_bank = wants_decision[StreamPlan] ? stream_pick[StreamPlan] :
      stream_pick[StreamList];

  // ---------------------------------------------------------------------------
  // Bank and stream control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_state    <= {NumBanks{BankFree}};
      bank_cra_only <= '0;
      decided       <= '0;
      dropped       <= '0;
      finished      <= '0;
      head          <= 1'b0;
      stream_active <= '0;
      stream_bank   <= '0;
      stream_start  <= '0;
    end else begin
      stream_start <= '0;

      // Handoff and completion
      if (take_start) begin
        bank_state[plan.bank] <= BankFill;
      end
      if (take_ready) begin
        bank_state[plan.ready_bank]    <= BankReady;
        bank_cra_only[plan.ready_bank] <= plan.ready_cra_only;
      end

      // Emission order
      if (take_ready) begin
        if ((bank_state[!plan.ready_bank] == BankReady) && !release_bank[!plan.ready_bank]) begin
          head <= !plan.ready_bank;
        end else begin
          head <= plan.ready_bank;
        end
      end else if (release_bank[head]) begin
        head <= !head;
      end

      // Decision
      if (decide) begin
        decided[decide_bank] <= 1'b1;
        dropped[decide_bank] <= decide_drop;
      end

      // Streams
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (stream_go[stream]) begin
          stream_active[stream] <= 1'b1;
          stream_bank[stream]   <= stream_pick[stream];
          stream_start[stream]  <= 1'b1;
        end
        if (stream_skip[stream]) begin
          finished[stream][stream_pick[stream]] <= 1'b1;
        end
        if (stream_done[stream]) begin
          stream_active[stream]                 <= 1'b0;
          finished[stream][stream_bank[stream]] <= 1'b1;
        end
      end

      // Release
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (release_bank[bank]) begin
          bank_state[bank]           <= BankFree;
          decided[bank]              <= 1'b0;
          dropped[bank]              <= 1'b0;
          finished[StreamPlan][bank] <= 1'b0;
          finished[StreamList][bank] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plan buffers
  // ---------------------------------------------------------------------------
  logic        [NumStreams-1:0]                             read_request;
  logic        [NumStreams-1:0]                             read_bank;
  slot_t       [NumStreams-1:0]                             read_slot;
  logic        [NumStreams-1:0]                             read_grant;
  logic        [NumStreams-1:0]                             read_valid;
  entry_t      [NumStreams-1:0]                             read_entry;
  logic        [  NumBanks-1:0][      Words-1:0][WordW-1:0] valid_words;
  logic        [  NumBanks-1:0][      Words-1:0][WordW-1:0] cra_words;
  logic        [  NumBanks-1:0][      Words-1:0]            valid_summary;
  logic        [  NumBanks-1:0][      Words-1:0]            cra_summary;
  slot_count_t [  NumBanks-1:0]                             records_all;
  slot_count_t [  NumBanks-1:0]                             records_cra;
  vbdc_t       [  NumBanks-1:0]                             vbdc_all;
  unit_t       [  NumBanks-1:0][NumCarriers-1:0]            carrier_all;
  unit_t       [  NumBanks-1:0][NumCarriers-1:0]            carrier_cra;
  sf_t         [  NumBanks-1:0]                             bank_sf;
  epoch_t      [  NumBanks-1:0]                             bank_epoch;
  logic        [  NumBanks-1:0][NumCarriers-1:0]            bank_enable;
  class_t      [  NumBanks-1:0][NumCarriers-1:0]            bank_class;

  oc_out_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (take_start),
      .clear_bank   (plan.bank),
      .meta_load    (begin_q && (bank_state[meta_bank_q] == BankFill)),
      .meta_bank    (meta_bank_q),
      .meta_sf      (meta_sf_q),
      .meta_epoch   (meta_epoch_q),
      .meta_enable  (meta_enable_q),
      .meta_class   (meta_class_q),
      .write        (write_q && (bank_state[write_bank] == BankFill)),
      .write_bank   (write_bank),
      .write_slot   (write_slot_q),
      .write_entry  (write_entry_q),
      .read_request (read_request),
      .read_bank    (read_bank),
      .read_slot    (read_slot),
      .read_grant   (read_grant),
      .read_valid   (read_valid),
      .read_entry   (read_entry),
      .valid_words  (valid_words),
      .cra_words    (cra_words),
      .valid_summary(valid_summary),
      .cra_summary  (cra_summary),
      .records_all  (records_all),
      .records_cra  (records_cra),
      .vbdc_all     (vbdc_all),
      .carrier_all  (carrier_all),
      .carrier_cra  (carrier_cra),
      .bank_sf      (bank_sf),
      .bank_epoch   (bank_epoch),
      .bank_enable  (bank_enable),
      .bank_class   (bank_class)
  );

  // A CRA-only plan carries no VBDC burst, so its byte sum is taken as zero
  // and only the full sum is kept per bank.
  always_comb begin
    decide_drop = sf_at_or_after(plan.current_sf, bank_sf[decide_bank]);
    decide_records = bank_cra_only[decide_bank] ? records_cra[decide_bank] :
        records_all[decide_bank];
    decide_vbdc = bank_cra_only[decide_bank] ? '0 : vbdc_all[decide_bank];
  end

  // ---------------------------------------------------------------------------
  // Readers
  // ---------------------------------------------------------------------------
  logic   [NumStreams-1:0]                 slot_valid;
  // Room is reserved before a read is issued, so the FIFO always takes the
  // returning entry and its in_ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [NumStreams-1:0]                 fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [NumStreams-1:0]                 fifo_out_valid;
  logic   [NumStreams-1:0]                 fifo_out_ready;
  entry_t [NumStreams-1:0]                 fifo_out_data;
  logic   [NumStreams-1:0][FifoCountW-1:0] fifo_count;
  logic   [NumStreams-1:0]                 room;

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_reader
    // A read is issued only when its entry will find room in the FIFO,
    // counting the read that is still in the RAM.
    assign room[stream] = (fifo_count[stream] + FifoCountW'(read_valid[stream])) <
        FifoCountW'(FifoDepth);
    assign read_request[stream] = slot_valid[stream] && room[stream];

    oc_out_walk u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (stream_start[stream]),
        .start_bank    (stream_bank[stream]),
        .start_cra_only(bank_cra_only[stream_bank[stream]]),
        .valid_words   (valid_words),
        .cra_words     (cra_words),
        .valid_summary (valid_summary),
        .cra_summary   (cra_summary),
        .slot_valid    (slot_valid[stream]),
        .slot          (read_slot[stream]),
        .slot_bank     (read_bank[stream]),
        .slot_taken    (read_grant[stream])
    );

    oc_fifo #(
        .Width(EntryW),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (read_valid[stream]),
        .in_ready (fifo_in_ready[stream]),
        .in_data  (read_entry[stream]),
        .out_valid(fifo_out_valid[stream]),
        .out_ready(fifo_out_ready[stream]),
        .out_data (fifo_out_data[stream]),
        .count    (fifo_count[stream])
    );
  end

  // ---------------------------------------------------------------------------
  // Plan stream
  // ---------------------------------------------------------------------------
  logic plan_bank;
  logic plan_tvalid;

  assign plan_bank = stream_bank[StreamPlan];

  oc_out_plan u_plan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (stream_start[StreamPlan]),
      .sf         (bank_sf[plan_bank]),
      .epoch      (bank_epoch[plan_bank]),
      .cra_only   (bank_cra_only[plan_bank]),
      .records    (bank_cra_only[plan_bank] ? records_cra[plan_bank] : records_all[plan_bank]),
      .enabled    (bank_enable[plan_bank]),
      .done       (stream_done[StreamPlan]),
      .entry_valid(fifo_out_valid[StreamPlan]),
      .entry      (fifo_out_data[StreamPlan]),
      .entry_ready(fifo_out_ready[StreamPlan]),
      .tdata      (m_plan_tdata),
      .tvalid     (plan_tvalid),
      .tready     (m_plan_tready),
      .tlast      (m_plan_tlast)
  );

  assign m_plan_tvalid = plan_tvalid && rst_n;

  // ---------------------------------------------------------------------------
  // Burst-list stream
  // ---------------------------------------------------------------------------
  logic list_bank;
  logic list_tvalid;

  assign list_bank = stream_bank[StreamList];

  oc_out_list u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (stream_start[StreamList]),
      .sf             (bank_sf[list_bank]),
      .epoch          (bank_epoch[list_bank]),
      .enabled        (bank_enable[list_bank]),
      .carrier_class  (bank_class[list_bank]),
      .carrier_records(bank_cra_only[list_bank] ? carrier_cra[list_bank] : carrier_all[list_bank]),
      .done           (stream_done[StreamList]),
      .entry_valid    (fifo_out_valid[StreamList]),
      .entry          (fifo_out_data[StreamList]),
      .entry_ready    (fifo_out_ready[StreamList]),
      .tdata          (m_list_tdata),
      .tdest          (m_list_tdest),
      .tvalid         (list_tvalid),
      .tready         (m_list_tready),
      .tlast          (m_list_tlast)
  );

  assign m_list_tvalid = list_tvalid && rst_n;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic        emitted_q;
  logic        dropped_q;
  slot_count_t records_q;
  vbdc_t       vbdc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitted_q <= 1'b0;
      dropped_q <= 1'b0;
      records_q <= '0;
      vbdc_q    <= '0;
    end else begin
      emitted_q <= decide && !decide_drop;
      dropped_q <= decide && decide_drop;
      records_q <= (decide && !decide_drop) ? decide_records : '0;
      vbdc_q    <= decide ? decide_vbdc : '0;
    end
  end

  assign events.plan_emitted = emitted_q;
  assign events.plan_records = records_q;
  assign events.vbdc_granted = emitted_q;
  assign events.plan_dropped = dropped_q;
  assign events.vbdc_dropped = dropped_q;
  assign events.vbdc_bytes   = CountW'(vbdc_q);

  // ---------------------------------------------------------------------------
  // Decisions for the allocator
  // ---------------------------------------------------------------------------
  // Plans are decided in hand-off order, so the parity of the decisions taken
  // tells the allocator whether the last plan it finished has been decided.
  logic decision_parity_q;
  logic decision_emitted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_parity_q  <= 1'b0;
      decision_emitted_q <= 1'b0;
    end else if (decide) begin
      decision_parity_q  <= !decision_parity_q;
      decision_emitted_q <= !decide_drop;
    end
  end

  assign plan.decision_parity  = decision_parity_q;
  assign plan.decision_emitted = decision_emitted_q;

endmodule
