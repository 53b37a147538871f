// =============================================================================
// oc_demod_out_fv.sv : output group and reservation proof harness
// =============================================================================

module oc_demod_out_fv
  import oc_demod_pkg::*;
#(
    parameter int unsigned NumCarriers      = 2,
    parameter int unsigned QueueDepth       = 8,
    parameter int unsigned ReportQueueDepth = 2
) (
    input logic clk,

    // Reservation at a burst start
    input logic reserve,

    // Stream items
    input logic                      stream_valid,
    input beat_kind_e                stream_kind,
    input logic       [CarrierW-1:0] stream_carrier,
    input logic       [        63:0] stream_beat,
    input logic                      stream_bank,
    input logic       [    TidW-1:0] stream_tid,
    input logic       [  ClassW-1:0] stream_class,

    // Side bursts
    input logic                  side_valid,
    input logic   [CarrierW-1:0] side_carrier,
    input burst_t                side_burst,

    // Output ready
    input logic m_burst_tready,
    input logic m_report_tready
);

  localparam int unsigned SkidDepth = 4;
  localparam int unsigned StageDepth = 2;
  localparam int unsigned IndexW = $clog2(NumCarriers);
  localparam int unsigned OutAddrW = $clog2(QueueDepth);
  localparam int unsigned OutCountW = $clog2(QueueDepth + 1);
  localparam int unsigned TallyW = 4;

  // Item and entry layouts of the unit
  localparam int unsigned ItemW = 2 + CarrierW + 64 + 1 + TidW + ClassW;
  localparam int unsigned ItemBeatLo = 1 + TidW + ClassW;
  localparam int unsigned ItemCarrierLo = ItemBeatLo + 64;
  localparam int unsigned ItemKindLo = ItemCarrierLo + CarrierW;
  localparam int unsigned EntryW = 64 + CarrierW + 1;

  typedef enum logic [1:0] {
    GroupIdle,
    GroupHeader,
    GroupBody
  } group_e;

  typedef logic [TallyW-1:0] tally_t;

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  function automatic logic step_ok(input group_e state, input beat_kind_e kind);
    case (state)
      GroupIdle:   return kind == KindHeader;
      GroupHeader: return kind == KindEstimate;
      default:     return (kind == KindLlr) || (kind == KindTrailer);
    endcase
  endfunction

  function automatic group_e step(input group_e state, input beat_kind_e kind);
    case (kind)
      KindHeader:   return GroupHeader;
      KindEstimate: return GroupBody;
      KindLlr:      return state;
      default:      return GroupIdle;
    endcase
  endfunction

  // Beats of a group still to be written once its header is written
  function automatic tally_t owed(input group_e state);
    case (state)
      GroupHeader: return tally_t'(2);
      GroupBody:   return tally_t'(1);
      default:     return tally_t'(0);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  oc_demod_stream_if stream ();
  oc_demod_side_if side ();
  oc_demod_event_if events ();
  oc_demod_ref_if refs ();

  logic                reserve_grant;
  logic [        63:0] m_burst_tdata;
  logic [CarrierW-1:0] m_burst_tdest;
  logic                m_burst_tlast;
  logic                m_burst_tvalid;
  logic [        63:0] m_report_tdata;
  logic                m_report_tvalid;

  assign stream.valid    = stream_valid;
  assign stream.kind     = stream_kind;
  assign stream.carrier  = stream_carrier;
  assign stream.beat     = stream_beat;
  assign stream.symbol_i = '0;
  assign stream.symbol_q = '0;
  assign stream.symbol   = '0;
  assign stream.bank     = stream_bank;
  assign stream.modcod   = '0;
  assign stream.tid      = stream_tid;
  assign stream.class_id = stream_class;
  assign stream.status   = '0;
  assign stream.esn0     = '0;
  assign side.valid      = side_valid;
  assign side.carrier    = side_carrier;
  assign side.burst      = side_burst;

  oc_demod_out #(
      .NumCarriers     (NumCarriers),
      .QueueDepth      (QueueDepth),
      .ReportQueueDepth(ReportQueueDepth)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve        (reserve),
      .reserve_grant  (reserve_grant),
      .stream         (stream),
      .side           (side),
      .events         (events),
      .refs           (refs),
      .m_burst_tdata  (m_burst_tdata),
      .m_burst_tdest  (m_burst_tdest),
      .m_burst_tlast  (m_burst_tlast),
      .m_burst_tvalid (m_burst_tvalid),
      .m_burst_tready (m_burst_tready),
      .m_report_tdata (m_report_tdata),
      .m_report_tvalid(m_report_tvalid),
      .m_report_tready(m_report_tready)
  );

  // ---------------------------------------------------------------------------
  // Stream source
  // ---------------------------------------------------------------------------
  // Each carrier's items come as header, estimate, LLR beats and trailer, and
  // carriers interleave freely. A stream group starts only for a reservation
  // granted in an earlier cycle that has no group yet.
  group_e              given_state     [NumCarriers];
  tally_t              unheaded;
  logic   [IndexW-1:0] stream_index;
  logic                stream_header;
  logic                stream_in_order;
  logic                stream_legal;

  assign stream_index = IndexW'(stream_carrier);
  assign stream_header = stream_valid && (stream_kind == KindHeader);
  assign stream_in_order = step_ok(given_state[stream_index], stream_kind);
  assign stream_legal = stream_in_order && (!stream_header || unheaded != '0) &&
      (stream_beat[63:62] == stream_kind) && (32'(stream_carrier) < NumCarriers);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      given_state <= '{default: GroupIdle};
      unheaded    <= '0;
    end else begin
      if (stream_valid) begin
        given_state[stream_index] <= step(given_state[stream_index], stream_kind);
      end
      unheaded <= unheaded + tally_t'(reserve_grant) - tally_t'(stream_header);
    end
  end

  always_comb begin
    if (rst_n) begin
      m_stream_legal : assume (!stream_valid || stream_legal);
      m_side_carrier : assume (!side_valid || 32'(side_carrier) < NumCarriers);
    end
  end

  // ---------------------------------------------------------------------------
  // Observed beats
  // ---------------------------------------------------------------------------
  group_e                  written_state   [NumCarriers];
  group_e                  stream_state    [NumCarriers];
  group_e                  out_state       [NumCarriers];
  logic       [ DataW-1:0] out_llrs        [NumCarriers];
  tally_t                  groups_in       [NumCarriers];
  tally_t                  groups_out      [NumCarriers];
  beat_kind_e              write_kind;
  logic       [IndexW-1:0] write_index;
  logic                    side_writing;
  beat_kind_e              out_kind;
  logic       [IndexW-1:0] out_index;
  logic                    out_take;
  logic                    side_idle;
  logic       [IndexW-1:0] side_index;
  logic       [IndexW-1:0] side_held_index;

  assign write_kind      = beat_kind_e'(u_out.write_entry[63:62]);
  assign write_index     = IndexW'(u_out.write_entry[64+:CarrierW]);
  assign side_idle       = (u_out.side_state == 2'd0);
  assign side_writing    = u_out.side_grant || !side_idle;
  assign side_index      = IndexW'(side_carrier);
  assign side_held_index = IndexW'(u_out.side_carrier_q);
  assign out_kind        = beat_kind_e'(m_burst_tdata[63:62]);
  assign out_index       = IndexW'(m_burst_tdest);
  assign out_take        = m_burst_tvalid && m_burst_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_state <= '{default: GroupIdle};
      stream_state  <= '{default: GroupIdle};
      out_state     <= '{default: GroupIdle};
      out_llrs      <= '{default: '0};
      groups_in     <= '{default: '0};
      groups_out    <= '{default: '0};
    end else begin
      if (u_out.write) begin
        written_state[write_index] <= step(written_state[write_index], write_kind);
        if (!side_writing) begin
          stream_state[write_index] <= step(stream_state[write_index], write_kind);
        end
      end
      if (out_take) begin
        out_state[out_index] <= step(out_state[out_index], out_kind);
        if (out_kind == KindHeader) begin
          out_llrs[out_index] <= '0;
        end else if (out_kind == KindLlr) begin
          out_llrs[out_index] <= out_llrs[out_index] + 1'b1;
        end
        if (out_kind == KindTrailer) begin
          groups_out[out_index] <= groups_out[out_index] + 1'b1;
        end
      end
      for (int c = 0; c < NumCarriers; c++) begin
        groups_in[c] <= groups_in[c] +
            tally_t'(stream_header && (stream_index == IndexW'(c))) +
            tally_t'(u_out.side_grant && (side_index == IndexW'(c)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beats held in the unit
  // ---------------------------------------------------------------------------
  // Each carrier's beats are folded in order from the output side: the stage
  // FIFO, the queue read in flight and the queue memory, and separately the
  // skid FIFO. Every beat must follow its predecessor of the same carrier.
  logic   [EntryW-1:0] held_entry  [StageDepth + 1 + QueueDepth];
  logic                held_valid  [StageDepth + 1 + QueueDepth];
  logic   [ ItemW-1:0] skid_entry  [                  SkidDepth];
  logic                skid_valid  [                  SkidDepth];
  logic                held_ok     [                NumCarriers];
  logic                held_llrs_ok[                NumCarriers];
  group_e              held_state  [                NumCarriers];
  tally_t              held_groups [                NumCarriers];
  logic   [ DataW-1:0] held_llrs   [                NumCarriers];
  logic                skid_ok     [                NumCarriers];
  group_e              skid_state  [                NumCarriers];
  tally_t              skid_groups [                NumCarriers];
  tally_t              skid_headers[                NumCarriers];
  logic                entries_ok;

  always_comb begin
    for (int i = 0; i < StageDepth; i++) begin
      held_entry[i] = u_out.u_stage.storage[(32'(u_out.u_stage.read_ptr)+i)%StageDepth];
      held_valid[i] = i < 32'(u_out.u_stage.count);
    end
    held_entry[StageDepth] = u_out.u_queue.rdata;
    held_valid[StageDepth] = u_out.read_back;
    for (int i = 0; i < QueueDepth; i++) begin
      held_entry[StageDepth+1+i] = u_out.u_queue.g_array.storage[OutAddrW'(32'(u_out.read_ptr)+i)];
      held_valid[StageDepth+1+i] = i < 32'(u_out.stored);
    end
    for (int i = 0; i < SkidDepth; i++) begin
      skid_entry[i] = u_out.u_skid.storage[(32'(u_out.u_skid.read_ptr)+i)%SkidDepth];
      skid_valid[i] = i < 32'(u_out.u_skid.count);
    end
  end

  always_comb begin
    entries_ok = 1'b1;
    for (int i = 0; i < StageDepth + 1 + QueueDepth; i++) begin
      if (held_valid[i]) begin
        entries_ok &= (held_entry[i][EntryW-1] == (held_entry[i][63:62] == KindTrailer)) &&
            (32'(held_entry[i][64+:CarrierW]) < NumCarriers);
      end
    end
    for (int i = 0; i < SkidDepth; i++) begin
      if (skid_valid[i]) begin
        entries_ok &= (skid_entry[i][ItemKindLo+:2] == skid_entry[i][ItemBeatLo+62+:2]) &&
            (32'(skid_entry[i][ItemCarrierLo+:CarrierW]) < NumCarriers);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      held_ok[c]      = 1'b1;
      held_llrs_ok[c] = 1'b1;
      held_state[c]   = out_state[c];
      held_groups[c]  = '0;
      held_llrs[c]    = out_llrs[c];
      for (int i = 0; i < StageDepth + 1 + QueueDepth; i++) begin
        if (held_valid[i] && (IndexW'(held_entry[i][64+:CarrierW]) == IndexW'(c))) begin
          held_ok[c] &= step_ok(held_state[c], beat_kind_e'(held_entry[i][63:62]));
          held_state[c] = step(held_state[c], beat_kind_e'(held_entry[i][63:62]));
          case (beat_kind_e'(held_entry[i][63:62]))
            KindHeader: held_llrs[c] = '0;
            KindLlr: held_llrs[c] = held_llrs[c] + 1'b1;
            KindTrailer: begin
              held_llrs_ok[c] &= (held_entry[i][36:27] == held_llrs[c]);
              held_groups[c] = held_groups[c] + 1'b1;
            end
            default: ;
          endcase
        end
      end

      skid_ok[c]      = 1'b1;
      skid_state[c]   = stream_state[c];
      skid_groups[c]  = '0;
      skid_headers[c] = '0;
      for (int i = 0; i < SkidDepth; i++) begin
        if (skid_valid[i] && (IndexW'(skid_entry[i][ItemCarrierLo+:CarrierW]) == IndexW'(c))) begin
          skid_ok[c] &= step_ok(skid_state[c], beat_kind_e'(skid_entry[i][ItemKindLo+:2]));
          skid_state[c] = step(skid_state[c], beat_kind_e'(skid_entry[i][ItemKindLo+:2]));
          if (beat_kind_e'(skid_entry[i][ItemKindLo+:2]) == KindTrailer) begin
            skid_groups[c] = skid_groups[c] + 1'b1;
          end
          if (beat_kind_e'(skid_entry[i][ItemKindLo+:2]) == KindHeader) begin
            skid_headers[c] = skid_headers[c] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  // Every granted reservation is held by a stream burst that has not given
  // its header yet, by the unwritten beats of an open group, or by a side
  // burst still writing.
  int unsigned owed_total;

  always_comb begin
    owed_total = 3 * 32'(unheaded);
    for (int c = 0; c < NumCarriers; c++) begin
      owed_total += 32'(owed(stream_state[c])) + 3 * 32'(skid_headers[c]);
    end
    if (u_out.side_state == 2'd1) begin
      owed_total += 2;
    end else if (u_out.side_state == 2'd2) begin
      owed_total += 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [OutCountW-1:0] free_space;
  logic                 drained;

  assign free_space = OutCountW'(QueueDepth) - u_out.occupancy;
  assign drained = (u_out.occupancy == '0) && (u_out.u_skid.count == '0) && side_idle;

  always_comb begin
    if (rst_n) begin
      // Groups at the output
      a_group_order : assert (!out_take || step_ok(out_state[out_index], out_kind));
      a_group_last : assert (!out_take || m_burst_tlast == (out_kind == KindTrailer));
`ifdef OC_FV_LLRS
      a_group_llrs :
      assert (!(out_take && out_kind == KindTrailer) ||
              m_burst_tdata[36:27] == out_llrs[out_index]);
`endif
      l_dest : assert (!m_burst_tvalid || 32'(m_burst_tdest) < NumCarriers);

      // Reservations
      a_reserved_fits :
      assert (u_out.occupancy <= OutCountW'(QueueDepth) && free_space >= u_out.reserved);
      l_reserved :
      assert (32'(u_out.reserved) == owed_total && u_out.reserved <= OutCountW'(QueueDepth));

      // Queue and skid state
      l_occupancy :
      assert (u_out.occupancy == u_out.stored + OutCountW'(u_out.stage_count) +
              OutCountW'(u_out.read_back));
      l_stored :
      assert (u_out.stored <= OutCountW'(QueueDepth) &&
              OutAddrW'(u_out.write_ptr - u_out.read_ptr) == OutAddrW'(u_out.stored));
      l_stage_room : assert (!u_out.read_back || u_out.u_stage.count != 2'd2);
      l_skid_room :
      assert (32'(u_out.u_skid.count) + (u_out.side_state == 2'd1 ? 2 :
                                          u_out.side_state == 2'd2 ? 1 : 0) <= 3);
      l_skid_pointers :
      assert (2'(u_out.u_skid.write_ptr - u_out.u_skid.read_ptr) == 2'(u_out.u_skid.count));
      l_stage_pointers :
      assert (u_out.u_stage.count <= 2'd2 &&
              (u_out.u_stage.write_ptr ^ u_out.u_stage.read_ptr) == u_out.u_stage.count[0]);
      l_side_state : assert (u_out.side_state != 2'd3);
      l_side_carrier : assert (side_idle || 32'(u_out.side_carrier_q) < NumCarriers);
      l_entries : assert (entries_ok);
    end
  end

  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    logic side_here;

    assign side_here = !side_idle && (side_held_index == IndexW'(c));

    always_comb begin
      if (rst_n) begin
        a_drained :
        assert (!drained || (out_state[c] == given_state[c] && groups_in[c] ==
                             groups_out[c] + tally_t'(given_state[c] != GroupIdle)));

        l_states :
        assert (given_state[c] != 2'd3 && stream_state[c] != 2'd3 &&
                written_state[c] != 2'd3 && out_state[c] != 2'd3);
        l_held : assert (held_ok[c] && held_state[c] == written_state[c]);
`ifdef OC_FV_LLRS
        l_held_llrs :
        assert (stream_state[c] == GroupIdle || side_here || held_llrs[c] == u_out.llrs_written[c]);
        l_side_llrs : assert (!side_here || held_llrs[c] == '0);
        l_held_count : assert (held_llrs_ok[c]);
`endif
        l_skid : assert (skid_ok[c] && skid_state[c] == given_state[c]);
        l_open : assert (u_out.open_group[c] == (stream_state[c] != GroupIdle));
        l_side_open :
        assert (!side_here || (stream_state[c] == GroupIdle && written_state[c] ==
                               (u_out.side_state == 2'd1 ? GroupHeader : GroupBody)));
        l_written : assert (side_here || written_state[c] == stream_state[c]);
        l_groups :
        assert (groups_in[c] == groups_out[c] + held_groups[c] + skid_groups[c] +
                tally_t'(side_here) + tally_t'(given_state[c] != GroupIdle));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic llr_dropped;
  logic burst_dropped;
  logic interleaved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_dropped   <= 1'b0;
      burst_dropped <= 1'b0;
      interleaved   <= 1'b0;
    end else begin
      if (u_out.drop_llr) begin
        llr_dropped <= 1'b1;
      end
      if (reserve && !reserve_grant) begin
        burst_dropped <= 1'b1;
      end
      if (out_take && out_state[out_index^1'b1] != GroupIdle) begin
        interleaved <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_full : cover (u_out.occupancy == OutCountW'(QueueDepth));
      c_llr_dropped : cover (out_take && out_kind == KindTrailer && llr_dropped);
      c_burst_dropped : cover (burst_dropped && u_out.side_trailer);
      c_interleaved : cover (out_take && out_kind == KindTrailer && interleaved);
      c_side_beside_group : cover (u_out.side_grant && u_out.open_group != '0);
    end
  end

endmodule
