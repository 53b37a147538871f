// =============================================================================
// oc_term_checker.sv : terminal store handshake and forwarding checks
// =============================================================================

module oc_term_checker
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals,
    parameter int unsigned Rows      = Terminals / 2,
    parameter int unsigned Pending   = 16
) (
    input logic clk,
    input logic rst_n,

    // Ingest
    input logic [IngestW-1:0] ingest_tdata,
    input logic               ingest_tvalid,
    input logic               ingest_tready,

    // Logon and logoff
    input logic                                    cmd_req_valid,
    input logic                                    cmd_req_ready,
    input logic [1+TidW+GroupW+ClassW+2*RateW-1:0] cmd_req_data,
    input logic                                    cmd_rsp_valid,
    input logic                                    init_done,

    // Es/N0 reports
    input logic   esn0_valid,
    input logic   esn0_ready,
    input logic   esn0_init,
    input tid_t   esn0_tid,
    input class_t esn0_report_class,
    input esn0_t  esn0_value,

    // Scan
    input logic      scan_req_valid,
    input logic      scan_req_ready,
    input scan_req_t scan_req,
    input logic      snap_valid,
    input logic      snap_ready,
    input snapshot_t snap,

    // Plan
    input logic plan_hold,
    input logic term_drained,

    // State RAM write port and the operation behind it
    input logic                    state_we,
    input logic [$clog2(Rows)-1:0] state_waddr,
    input logic [            63:0] state_wdata,
    input logic                    op_write,
    input logic                    op_half,

    // Parameter RAM ports and queue pushes
    input logic param_read,
    input logic param_write,
    input logic esn0_push,
    input logic esn0_push_ready,
    input logic snap_push,
    input logic snap_push_ready,

    // Clipped bytes
    input logic       clip_valid,
    input vbdc_clip_t clip_bytes
);

  localparam int unsigned PtrW = $clog2(Pending);
  localparam int unsigned HalfW = 32;

  // ---------------------------------------------------------------------------
  // Outstanding scan requests and commands
  // ---------------------------------------------------------------------------
  tid_t            scan_tids    [Pending];
  logic [PtrW-1:0] scan_head;
  logic [PtrW-1:0] scan_tail;
  logic [  PtrW:0] scan_pending;
  logic [  PtrW:0] cmd_pending;
  logic            req_take;
  logic            snap_take;
  logic            cmd_take;

  assign req_take  = scan_req_valid && scan_req_ready;
  assign snap_take = snap_valid && snap_ready;
  assign cmd_take  = cmd_req_valid && cmd_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_head    <= '0;
      scan_tail    <= '0;
      scan_pending <= '0;
      cmd_pending  <= '0;
    end else begin
      if (req_take) begin
        scan_tids[scan_tail] <= scan_req.tid;
        scan_tail            <= scan_tail + 1'b1;
      end
      if (snap_take) begin
        scan_head <= scan_head + 1'b1;
      end
      scan_pending <= scan_pending + (PtrW + 1)'(req_take) - (PtrW + 1)'(snap_take);
      cmd_pending  <= cmd_pending + (PtrW + 1)'(cmd_take) - (PtrW + 1)'(cmd_rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the state RAM
  // ---------------------------------------------------------------------------
  logic [      1:0][HalfW-1:0] shadow       [Rows];
  logic [HalfW-1:0]            write_other;
  logic [HalfW-1:0]            shadow_other;

  assign write_other  = op_half ? state_wdata[HalfW-1:0] : state_wdata[2*HalfW-1:HalfW];
  assign shadow_other = op_half ? shadow[state_waddr][0] : shadow[state_waddr][1];

  always_ff @(posedge clk) begin
    if (state_we) begin
      shadow[state_waddr] <= state_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_ingest_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_tvalid && !ingest_tready |=> ingest_tvalid && $stable(
      ingest_tdata
  ));

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_req_valid && !cmd_req_ready |=> cmd_req_valid && $stable(
      cmd_req_data
  ));

  a_scan_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req_valid && !scan_req_ready |=> scan_req_valid && $stable(
      scan_req
  ));

  a_snap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid && !snap_ready |=> snap_valid && $stable(
      snap
  ));

  a_esn0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      esn0_valid && !esn0_ready |=> esn0_valid &&
      $stable(
      {esn0_init, esn0_tid, esn0_report_class, esn0_value}
  ));

  // ---------------------------------------------------------------------------
  // Sweep and hold
  // ---------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ingest_tready);

  a_ready_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !ingest_tready && !cmd_req_ready && !scan_req_ready);

  a_init_done_kept :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_ready_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) plan_hold |-> !ingest_tready);

  a_drained_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) term_drained |-> plan_hold);

  // ---------------------------------------------------------------------------
  // Snapshots and responses
  // ---------------------------------------------------------------------------
  a_snap_requested :
  assert property (@(posedge clk) disable iff (!rst_n) snap_take |-> scan_pending != '0);

  a_snap_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) snap_take |-> snap.tid == scan_tids[scan_head]);

  a_scan_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) scan_pending <= (PtrW + 1)'(Pending));

  a_absent_snap_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid && !snap.present |-> snap.group == '0 && snap.class_min == '0 &&
      snap.cra_kbps == '0 && snap.rbdc_kbps == '0 && snap.vbdc_bytes == '0);

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_rsp_valid |-> cmd_pending != '0);

  // ---------------------------------------------------------------------------
  // Es/N0 forwarding
  // ---------------------------------------------------------------------------
  a_esn0_tid :
  assert property (@(posedge clk) disable iff (!rst_n) esn0_valid |-> 32'(esn0_tid) < Terminals);

  a_esn0_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      esn0_valid && !esn0_init |-> esn0_report_class < class_t'(NumClasses));

  a_esn0_init_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      esn0_valid && esn0_init |-> esn0_report_class == '0 && esn0_value == '0);

  // ---------------------------------------------------------------------------
  // Read-modify-write forwarding
  // ---------------------------------------------------------------------------
  // The record that shares a row with the one being updated must be written
  // back exactly as last written, whatever the spacing of the two writes.
  a_row_partner_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
      state_we && op_write |-> write_other == shadow_other);

  a_param_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(param_read && param_write));

  a_esn0_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) esn0_push |-> esn0_push_ready);

  a_snap_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) snap_push |-> snap_push_ready);

  // ---------------------------------------------------------------------------
  // Clipped bytes
  // ---------------------------------------------------------------------------
  // A full backlog and a full message over a limit of 0 clip the most
  a_clip_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      clip_valid |-> clip_bytes != '0 && clip_bytes <= 2 * vbdc_clip_t'({VbdcW{1'b1}}));

endmodule
