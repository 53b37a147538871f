// =============================================================================
// oc_demod_out_checker.sv : output queue reservation and group assertions
// =============================================================================

module oc_demod_out_checker
  import oc_demod_pkg::*;
#(
    parameter int unsigned OutCountW   = $clog2(OutDepth + 1),
    parameter int unsigned StageCountW = 2
) (
    input logic clk,
    input logic rst_n,

    // Space
    input logic       [  OutCountW-1:0] occupancy,
    input logic       [  OutCountW-1:0] reserved,
    input logic       [  OutCountW-1:0] stored,
    input logic       [StageCountW-1:0] stage_count,
    input logic                         read_back,
    input logic                         stage_in_ready,
    input logic                         stream_valid,
    input beat_kind_e                   stream_kind,
    input logic       [   CarrierW-1:0] stream_carrier,
    input logic                         skid_in_ready,
    input logic                         skid_empty,

    // Side bursts
    input logic                side_valid,
    input logic                side_ready,
    input logic [CarrierW-1:0] side_carrier,
    input logic [Carriers-1:0] open_group,
    input logic                side_grant,
    input logic                side_idle,

    // Queue writes
    input logic                write,
    input logic [        63:0] write_data,
    input logic [CarrierW-1:0] write_dest,
    input logic                write_last,

    // Burst output
    input logic [        63:0] m_burst_tdata,
    input logic [CarrierW-1:0] m_burst_tdest,
    input logic                m_burst_tlast,
    input logic                m_burst_tvalid,
    input logic                m_burst_tready,

    // Reports
    input logic report_push,
    input logic m_report_tvalid
);

  typedef enum logic [1:0] {
    GroupIdle,
    GroupHeader,
    GroupBody
  } group_e;

  // ---------------------------------------------------------------------------
  // Space and reservations
  // ---------------------------------------------------------------------------
  a_reserved_fits :
  assert property (@(posedge clk) disable iff (!rst_n) OutCountW'(OutDepth) - occupancy >= reserved)
  else
    $error(
        "%m: free space %0d below the %0d reserved beats",
        OutDepth - $sampled(
            occupancy
        ),
        $sampled(
            reserved
        )
    );

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OutCountW'(OutDepth))
  else $error("%m: output queue holds %0d beats", $sampled(occupancy));

  a_occupancy_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy == stored + OutCountW'(stage_count) + OutCountW'(read_back))
  else $error("%m: queue count does not match memory and stage");

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid |-> skid_in_ready)
  else $error("%m: stream item lost at a full skid FIFO");

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_back |-> stage_in_ready)
  else $error("%m: queue read lost at a full output stage");

  a_side_closed_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_valid && side_ready |-> !open_group[side_carrier])
  else $error("%m: side burst taken while carrier %0d has an open group", $sampled(side_carrier));

  a_report_at_reset :
  assert property (@(posedge clk) !rst_n |=> !m_report_tvalid && !m_burst_tvalid)
  else $error("%m: output valid after reset");

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  // The same sequence is checked where beats enter the queue and where they
  // leave it: header, estimate, LLR beats, trailer, one group at a time per
  // carrier, and the trailer's LLR count equal to the beats in between.
  group_e                 write_state[Carriers];
  group_e                 out_state  [Carriers];
  logic       [DataW-1:0] out_llrs   [Carriers];
  beat_kind_e             write_kind;
  beat_kind_e             out_kind;
  logic                   out_take;

  assign write_kind = beat_kind_e'(write_data[63:62]);
  assign out_kind   = beat_kind_e'(m_burst_tdata[63:62]);
  assign out_take   = m_burst_tvalid && m_burst_tready;

  function automatic logic step_ok(input group_e state, input beat_kind_e kind);
    case (state)
      GroupIdle:   return kind == KindHeader;
      GroupHeader: return kind == KindEstimate;
      default:     return (kind == KindLlr) || (kind == KindTrailer);
    endcase
  endfunction

  function automatic group_e step(input beat_kind_e kind);
    case (kind)
      KindHeader: return GroupHeader;
      KindTrailer: return GroupIdle;
      default: return GroupBody;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Carriers; c++) begin
        write_state[c] <= GroupIdle;
        out_state[c]   <= GroupIdle;
        out_llrs[c]    <= '0;
      end
    end else begin
      if (write) begin
        write_state[write_dest] <= step(write_kind);
      end
      if (out_take) begin
        out_state[m_burst_tdest] <= step(out_kind);
        if (out_kind == KindHeader) begin
          out_llrs[m_burst_tdest] <= '0;
        end else if (out_kind == KindLlr) begin
          out_llrs[m_burst_tdest] <= out_llrs[m_burst_tdest] + 1'b1;
        end
      end
    end
  end

  a_write_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> step_ok(
      write_state[write_dest], write_kind
  ))
  else
    $error(
        "%m: beat of kind %0d out of sequence for carrier %0d",
        $sampled(
            write_kind
        ),
        $sampled(
            write_dest
        )
    );

  a_write_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> write_last == (write_kind == KindTrailer))
  else $error("%m: TLAST not on the trailer alone");

  a_out_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> step_ok(
      out_state[m_burst_tdest], out_kind
  ))
  else
    $error(
        "%m: output beat of kind %0d out of sequence for carrier %0d",
        $sampled(
            out_kind
        ),
        $sampled(
            m_burst_tdest
        )
    );

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> m_burst_tlast == (out_kind == KindTrailer))
  else $error("%m: output TLAST not on the trailer alone");

  a_out_llr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && (out_kind == KindTrailer) |-> m_burst_tdata[36:27] == out_llrs[m_burst_tdest])
  else
    $error(
        "%m: trailer of carrier %0d counts %0d LLR beats, %0d left",
        $sampled(
            m_burst_tdest
        ),
        $sampled(
            m_burst_tdata[36:27]
        ),
        $sampled(
            out_llrs[m_burst_tdest]
        )
    );

  // ---------------------------------------------------------------------------
  // Groups in and out
  // ---------------------------------------------------------------------------
  // Once the unit holds no beat, every group that entered it, by a stream
  // header or a side burst, has left it whole, but for the stream group
  // still coming in.
  group_e      given_state[Carriers];
  int unsigned groups_in  [Carriers];
  int unsigned groups_out [Carriers];
  logic        drained;

  assign drained = (occupancy == '0) && skid_empty && side_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Carriers; c++) begin
        given_state[c] <= GroupIdle;
        groups_in[c]   <= 0;
        groups_out[c]  <= 0;
      end
    end else begin
      if (stream_valid) begin
        given_state[stream_carrier] <= step(stream_kind);
      end
      // A side grant and a stream header of one carrier can share a cycle
      for (int c = 0; c < Carriers; c++) begin
        groups_in[c] <= groups_in[c] +
            ((stream_valid && (stream_kind == KindHeader) && (stream_carrier == CarrierW'(c))) ?
             1 : 0) + ((side_grant && (side_carrier == CarrierW'(c))) ? 1 : 0);
      end
      if (out_take && (out_kind == KindTrailer)) begin
        groups_out[m_burst_tdest] <= groups_out[m_burst_tdest] + 1;
      end
    end
  end

  for (genvar c = 0; c < Carriers; c++) begin : g_drained
    a_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        drained |-> (out_state[c] == given_state[c]) &&
        (groups_in[c] == groups_out[c] + ((given_state[c] != GroupIdle) ? 1 : 0)))
    else
      $error(
          "%m: carrier %0d has %0d groups in and %0d out with the unit empty",
          c,
          $sampled(
              groups_in[c]
          ),
          $sampled(
              groups_out[c]
          )
      );
  end

  a_report_on_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_push |-> write && (write_kind == KindTrailer) && (write_data[61:59] == StatusOk))
  else $error("%m: report without an OK trailer");

endmodule
