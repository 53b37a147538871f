// =============================================================================
// oc_demod_out.sv : burst output queue, reservations and reports
// =============================================================================

module oc_demod_out
  import oc_demod_pkg::*;
#(
    parameter  int unsigned NumCarriers      = oc_demod_pkg::Carriers,
    parameter  int unsigned QueueDepth       = oc_demod_pkg::OutDepth,
    parameter  int unsigned ReportQueueDepth = oc_demod_pkg::ReportDepth,
    localparam int unsigned SkidDepth        = 4,
    localparam int unsigned StageDepth       = 2,
    localparam int unsigned OutAddrW         = $clog2(QueueDepth),
    localparam int unsigned OutCountW        = $clog2(QueueDepth + 1),
    localparam int unsigned EntryW           = 64 + CarrierW + 1
) (
    input logic clk,
    input logic rst_n,

    // Reservation for a burst start at the ingest
    input  logic reserve,
    output logic reserve_grant,

    // Items and side bursts
    oc_demod_stream_if.sink stream,
    oc_demod_side_if.sink   side,

    // Counters and bank references
    oc_demod_event_if.source events,
    oc_demod_ref_if.source   refs,

    // Burst output
    output logic [        63:0] m_burst_tdata,
    output logic [CarrierW-1:0] m_burst_tdest,
    output logic                m_burst_tlast,
    output logic                m_burst_tvalid,
    input  logic                m_burst_tready,

    // Reports
    output logic [63:0] m_report_tdata,
    output logic        m_report_tvalid,
    input  logic        m_report_tready
);

  typedef struct packed {
    beat_kind_e          kind;
    logic [CarrierW-1:0] carrier;
    logic [63:0]         beat;
    logic                bank;
    logic [TidW-1:0]     tid;
    logic [ClassW-1:0]   class_id;
  } item_t;

  typedef enum logic [1:0] {
    SideIdle,
    SideEstimate,
    SideTrailer
  } side_state_e;

  localparam int unsigned ItemW = $bits(item_t);
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam logic [OutCountW:0] GroupReserve = (OutCountW + 1)'(GroupBeats);

  // ---------------------------------------------------------------------------
  // Stream skid
  // ---------------------------------------------------------------------------
  // Stream items pass a short FIFO so that a side burst can write its three
  // beats back to back while the stream goes on. A side burst starts only
  // when the FIFO is empty, so it never holds more than three items.
  item_t                  stream_item;
  item_t                  skid_item;
  logic                   skid_valid;
  logic                   skid_pop;
  logic  [SkidCountW-1:0] skid_count;
  logic                   skid_in_ready;

  assign stream_item = '{
          kind: stream.kind,
          carrier: stream.carrier,
          beat: stream.beat,
          bank: stream.bank,
          tid: stream.tid,
          class_id: stream.class_id
      };

  oc_fifo #(
      .Width(ItemW),
      .Depth(SkidDepth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream.valid),
      .in_ready (skid_in_ready),
      .in_data  (stream_item),
      .out_valid(skid_valid),
      .out_ready(skid_pop),
      .out_data (skid_item),
      .count    (skid_count)
  );

  // ---------------------------------------------------------------------------
  // Queue space
  // ---------------------------------------------------------------------------
  logic        [OutCountW-1:0] occupancy;
  logic        [OutCountW-1:0] reserved;
  logic signed [  OutCountW:0] available;

  assign available = signed'({1'b0, OutCountW'(QueueDepth) - occupancy}) -
      signed'({1'b0, reserved});

  // ---------------------------------------------------------------------------
  // Side bursts
  // ---------------------------------------------------------------------------
  side_state_e                   side_state;
  logic        [   CarrierW-1:0] side_carrier_q;
  logic        [     ClassW-1:0] side_class_q;
  logic        [    StatusW-1:0] side_status_q;
  logic        [NumCarriers-1:0] open_group;
  logic                          side_take;
  logic                          side_grant;

  assign side.ready = rst_n && (side_state == SideIdle) && (skid_count == '0) &&
      !open_group[side.carrier] && !reserve;
  assign side_take = side.valid && side.ready;
  assign side_grant = side_take && (available >= signed'(GroupReserve));
  assign reserve_grant = reserve && (available >= signed'(GroupReserve));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_state <= SideIdle;
    end else begin
      case (side_state)
        SideIdle:     side_state <= side_grant ? SideEstimate : SideIdle;
        SideEstimate: side_state <= SideTrailer;
        default:      side_state <= SideIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (side_grant) begin
      side_carrier_q <= side.carrier;
      side_class_q   <= side.burst.class_id;
      side_status_q  <= side.burst.status;
    end
  end

  // ---------------------------------------------------------------------------
  // Write selection
  // ---------------------------------------------------------------------------
  logic        [  DataW-1:0] llrs_written   [NumCarriers];
  logic        [  DataW-1:0] llrs_dropped   [NumCarriers];
  logic                      write;
  logic        [ EntryW-1:0] write_entry;
  logic                      write_llr;
  logic                      drop_llr;
  logic                      give_back;
  logic        [StatusW-1:0] trailer_status;
  logic                      stream_trailer;
  logic                      side_trailer;
  logic                      stream_header;
  logic        [       63:0] trailer_beat;

  logic signed [OutCountW:0] llr_floor;

  assign skid_pop  = skid_valid && (side_state == SideIdle) && !side_take;
  assign llr_floor = reserve_grant ? signed'(GroupReserve) : '0;

  always_comb begin
    trailer_beat        = skid_item.beat;
    trailer_beat[46:37] = llrs_dropped[skid_item.carrier];
    trailer_beat[36:27] = llrs_written[skid_item.carrier];
  end

  always_comb begin
    write          = 1'b0;
    write_entry    = '0;
    write_llr      = 1'b0;
    drop_llr       = 1'b0;
    give_back      = 1'b0;
    stream_header  = 1'b0;
    stream_trailer = 1'b0;
    side_trailer   = 1'b0;
    trailer_status = StatusOk;

    if (side_grant) begin
      write       = 1'b1;
      give_back   = 1'b1;
      write_entry = {1'b0, side.carrier, pack_header(side.burst)};
    end else if (side_state == SideEstimate) begin
      write       = 1'b1;
      give_back   = 1'b1;
      write_entry = {1'b0, side_carrier_q, pack_estimate(side_class_q, '0, 1'b0)};
    end else if (side_state == SideTrailer) begin
      write          = 1'b1;
      give_back      = 1'b1;
      side_trailer   = 1'b1;
      trailer_status = side_status_q;
      write_entry    = {1'b1, side_carrier_q, pack_trailer(side_status_q, '0, '0, '0)};
    end else if (skid_pop) begin
      case (skid_item.kind)
        KindHeader: begin
          write         = 1'b1;
          give_back     = 1'b1;
          stream_header = 1'b1;
          write_entry   = {1'b0, skid_item.carrier, skid_item.beat};
        end
        KindEstimate: begin
          write       = 1'b1;
          give_back   = 1'b1;
          write_entry = {1'b0, skid_item.carrier, skid_item.beat};
        end
        KindLlr: begin
          // Burst starts reserve first, an LLR beat takes what is left
          if (available > llr_floor) begin
            write       = 1'b1;
            write_llr   = 1'b1;
            write_entry = {1'b0, skid_item.carrier, skid_item.beat};
          end else begin
            drop_llr = 1'b1;
          end
        end
        default: begin
          write          = 1'b1;
          give_back      = 1'b1;
          stream_trailer = 1'b1;
          trailer_status = skid_item.beat[61:59];
          write_entry    = {1'b1, skid_item.carrier, trailer_beat};
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Groups and LLR counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_group <= '0;
    end else if (stream_header) begin
      open_group[skid_item.carrier] <= 1'b1;
    end else if (stream_trailer) begin
      open_group[skid_item.carrier] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_header) begin
      llrs_written[skid_item.carrier] <= '0;
      llrs_dropped[skid_item.carrier] <= '0;
    end
    if (write_llr) begin
      llrs_written[skid_item.carrier] <= llrs_written[skid_item.carrier] + 1'b1;
    end
    if (drop_llr) begin
      llrs_dropped[skid_item.carrier] <= llrs_dropped[skid_item.carrier] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Space and reservations
  // ---------------------------------------------------------------------------
  logic burst_pop;

  assign burst_pop = m_burst_tvalid && m_burst_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      reserved  <= '0;
    end else begin
      occupancy <= occupancy + OutCountW'(write) - OutCountW'(burst_pop);
      reserved  <= reserved + ((reserve_grant || side_grant) ? OutCountW'(GroupBeats) : '0)
          - OutCountW'(give_back);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue memory
  // ---------------------------------------------------------------------------
  logic [   OutAddrW-1:0] write_ptr;
  logic [   OutAddrW-1:0] read_ptr;
  logic [  OutCountW-1:0] stored;
  logic                   read_issue;
  logic                   read_back;
  logic [     EntryW-1:0] read_entry;
  logic [StageCountW-1:0] stage_count;
  logic                   stage_in_ready;
  logic [     EntryW-1:0] stage_entry;

  // A read is issued only when the two-entry stage will have room for it
  assign read_issue = (stored != '0) &&
      ((StageCountW + 1)'(stage_count) + (StageCountW + 1)'(read_back) -
       (StageCountW + 1)'(burst_pop) < (StageCountW + 1)'(StageDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      read_back <= 1'b0;
    end else begin
      write_ptr <= write_ptr + OutAddrW'(write);
      read_ptr  <= read_ptr + OutAddrW'(read_issue);
      stored    <= stored + OutCountW'(write) - OutCountW'(read_issue);
      read_back <= read_issue;
    end
  end

  oc_ram_1r1w #(
      .Depth(QueueDepth),
      .Width(EntryW)
  ) u_queue (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_ptr),
      .rdata(read_entry),
      .we   (write),
      .waddr(write_ptr),
      .wdata(write_entry)
  );

  oc_fifo #(
      .Width(EntryW),
      .Depth(StageDepth)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_back),
      .in_ready (stage_in_ready),
      .in_data  (read_entry),
      .out_valid(m_burst_tvalid),
      .out_ready(m_burst_tready),
      .out_data (stage_entry),
      .count    (stage_count)
  );

  assign m_burst_tlast = stage_entry[EntryW-1];
  assign m_burst_tdest = stage_entry[EntryW-2-:CarrierW];
  assign m_burst_tdata = stage_entry[63:0];

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  logic                                  report_push;
  logic                                  report_in_ready;
  logic [$clog2(ReportQueueDepth+1)-1:0] report_count;

  assign report_push = stream_trailer && (trailer_status == StatusOk);

  oc_fifo #(
      .Width(64),
      .Depth(ReportQueueDepth)
  ) u_reports (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (report_push),
      .in_ready (report_in_ready),
      .in_data  (pack_report(skid_item.tid, skid_item.class_id, skid_item.beat[58:47])),
      .out_valid(m_report_tvalid),
      .out_ready(m_report_tready),
      .out_data (m_report_tdata),
      .count    (report_count)
  );

  // ---------------------------------------------------------------------------
  // Events and bank release
  // ---------------------------------------------------------------------------
  logic                trailer;
  logic [Counters-1:0] count_next;

  assign trailer = stream_trailer || side_trailer;

  always_comb begin
    count_next                      = '0;
    count_next[CountBursts]         = trailer;
    count_next[CountDetected]       = stream_header && (skid_item.beat[61:59] == StatusOk);
    count_next[CountMissed]         = trailer && (trailer_status == StatusMissed);
    count_next[CountLate]           = trailer && (trailer_status == StatusLate);
    count_next[CountGap]            = trailer && (trailer_status == StatusGap);
    count_next[CountOverrun]        = trailer && (trailer_status == StatusOverrun);
    count_next[CountNoEpoch]        = trailer && (trailer_status == StatusNoEpoch);
    count_next[CountBurstsDropped]  = (reserve && !reserve_grant) || (side_take && !side_grant);
    count_next[CountLlrDropped]     = drop_llr;
    count_next[CountReportsDropped] = report_push && !report_in_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.count      <= '0;
      refs.release_ref  <= 1'b0;
      refs.release_bank <= 1'b0;
    end else begin
      events.count      <= count_next;
      refs.release_ref  <= stream_trailer;
      refs.release_bank <= skid_item.bank;
    end
  end

  assign refs.take      = 1'b0;
  assign refs.take_bank = 1'b0;

endmodule
