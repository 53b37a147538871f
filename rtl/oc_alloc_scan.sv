// =============================================================================
// oc_alloc_scan.sv : descending scan, demand table fill, list build
// =============================================================================

module oc_alloc_scan
  import oc_pkg::*;
  import oc_alloc_pkg::*;
#(
    parameter  int unsigned Terminals = NumTerminals,
    parameter  int unsigned Window    = 16,
    localparam int unsigned AddrW     = $clog2(Terminals)
) (
    input logic clk,
    input logic rst_n,

    // Plan control
    input  logic start,
    input  logic settle_enable,
    input  logic seed_enable,
    input  logic seed_from_cra,
    output logic done,

    oc_scan_if.alloc scan,

    // Demand table port
    output logic                      entry_en,
    output logic                      entry_we,
    output logic          [AddrW-1:0] entry_addr,
    output demand_entry_t             entry_wdata,
    input  vbdc_t                     prev_granted,
    input  logic                      prev_edge_cra,
    input  logic                      prev_edge_all,

    // List pointer writes
    output logic [NumLists-1:0]            next_we,
    output logic [NumLists-1:0][AddrW-1:0] next_addr,
    output logic [NumLists-1:0][AddrW-1:0] next_wdata,

    // List inserts
    output logic                  insert,
    output logic   [   AddrW-1:0] insert_tid,
    output group_t                insert_group,
    output logic   [NumLists-1:0] insert_member
);

  localparam int unsigned ReqDepth = 2;
  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned WindowW = $clog2(Window + 1);
  localparam int unsigned GroupCountW = $clog2(NumGroups);

  typedef logic [AddrW-1:0] addr_t;

  localparam addr_t LastTid = addr_t'(Terminals - 1);

  typedef enum logic [1:0] {
    ScanIdle,
    ScanRun,
    ScanClose
  } scan_state_e;

  scan_state_e state;

  // ---------------------------------------------------------------------------
  // Old entry reads
  // ---------------------------------------------------------------------------
  logic reading;
  addr_t read_tid;
  logic read_pending;
  addr_t pending_tid;
  logic read_want;
  logic read_grant;
  logic write_want;
  logic write_grant;
  logic turn_write;

  // verilator lint_off UNUSEDSIGNAL
  // Both FIFOs reserve room when the read is issued, so they never refuse.
  logic req_room;
  logic seed_room;
  // verilator lint_on UNUSEDSIGNAL

  logic req_push;
  scan_req_t req_in;
  logic [ReqCountW-1:0] req_count;
  logic seed_in;
  logic seed_out;
  logic seed_valid;
  logic seed_pop;
  logic [WindowW-1:0] seed_count;
  logic stage_valid;

  // Read issue
  assign read_want = reading
      && (seed_count + WindowW'(read_pending) < WindowW'(Window))
      && (req_count + ReqCountW'(read_pending) < ReqCountW'(ReqDepth));

  assign write_want = stage_valid;

  // Reads and writes take turns on the single port
  always_comb begin
    read_grant  = read_want;
    write_grant = write_want;
    if (read_want && write_want) begin
      read_grant  = !turn_write;
      write_grant = turn_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading      <= 1'b0;
      read_tid     <= '0;
      read_pending <= 1'b0;
      pending_tid  <= '0;
      turn_write   <= 1'b0;
    end else begin
      read_pending <= read_grant;
      if (read_grant) begin
        pending_tid <= read_tid;
        turn_write  <= 1'b1;
        if (read_tid == '0) begin
          reading <= 1'b0;
        end else begin
          read_tid <= read_tid - 1'b1;
        end
      end else if (write_grant) begin
        turn_write <= 1'b0;
      end

      if (start) begin
        reading  <= 1'b1;
        read_tid <= LastTid;
      end
    end
  end

  // Settlement and seed from the previous plan
  assign req_push            = read_pending;
  assign req_in.tid          = tid_t'(pending_tid);
  assign req_in.settle_bytes = settle_enable ? prev_granted : '0;
  assign seed_in             = seed_enable && (seed_from_cra ? prev_edge_cra : prev_edge_all);

  oc_fifo #(
      .Width($bits(scan_req_t)),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (req_room),
      .in_data  (req_in),
      .out_valid(scan.req_valid),
      .out_ready(scan.req_ready),
      .out_data (scan.req),
      .count    (req_count)
  );

  oc_fifo #(
      .Width(1),
      .Depth(Window)
  ) u_seed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (seed_room),
      .in_data  (seed_in),
      .out_valid(seed_valid),
      .out_ready(seed_pop),
      .out_data (seed_out),
      .count    (seed_count)
  );

  // ---------------------------------------------------------------------------
  // Demand records
  // ---------------------------------------------------------------------------
  demand_entry_t dem_entry;
  logic [NumLists-1:0] dem_member;
  demand_entry_t stage_entry;
  logic [NumLists-1:0] member;
  addr_t write_tid;
  logic dem_take;

  assign scan.dem_ready = (state == ScanRun) && seed_valid && (!stage_valid || write_grant);
  assign dem_take = scan.dem_valid && scan.dem_ready;
  assign seed_pop = dem_take;

  // New entry
  always_comb begin
    dem_entry            = '0;
    dem_entry.present    = scan.dem.present;
    dem_entry.group      = scan.dem.group;
    dem_entry.pref_class = scan.dem.pref_class;
    dem_entry.usable     = scan.dem.usable;
    dem_entry.modcod     = scan.dem.modcod;
    dem_entry.cra_left   = scan.dem.n_cra;
    dem_entry.rbdc_left  = scan.dem.n_rbdc;
    dem_entry.vbdc_left  = scan.dem.vbdc_bytes;
    dem_entry.seed       = seed_out;
  end

  assign dem_member[ListRbdc] = scan.dem.present && (scan.dem.n_rbdc != '0);
  assign dem_member[ListVbdc] = scan.dem.present && (scan.dem.vbdc_bytes != '0);
  assign dem_member[ListAll]  = scan.dem.present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (dem_take) begin
      stage_valid <= 1'b1;
    end else if (write_grant) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dem_take) begin
      stage_entry <= dem_entry;
      member      <= dem_member;
    end
  end

  assign entry_wdata = stage_entry;
  assign entry_en = read_grant || write_grant;
  assign entry_we = write_grant;
  assign entry_addr = write_grant ? write_tid : read_tid;

  // ---------------------------------------------------------------------------
  // List heads
  // ---------------------------------------------------------------------------
  logic [NumGroups-1:0][NumLists-1:0] list_used;
  addr_t [NumGroups-1:0][NumLists-1:0] list_head;
  addr_t [NumGroups-1:0][NumLists-1:0] list_tail;
  logic [GroupCountW-1:0] close_group;
  group_t stage_group;

  assign stage_group = stage_entry.group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_used <= '0;
    end else if (start) begin
      list_used <= '0;
    end else if (write_grant) begin
      for (int list = 0; list < NumLists; list++) begin
        if (member[list]) begin
          list_used[stage_group][list] <= 1'b1;
        end
      end
    end
  end

  // The scan runs downwards and inserts at the head, so each list comes out
  // in ascending tid order and the first member inserted is its tail.
  always_ff @(posedge clk) begin
    if (write_grant) begin
      for (int list = 0; list < NumLists; list++) begin
        if (member[list]) begin
          list_head[stage_group][list] <= write_tid;
          if (!list_used[stage_group][list]) begin
            list_tail[stage_group][list] <= write_tid;
          end
        end
      end
    end
  end

  // Own pointers on insert, tail to head at closure. A first member points at
  // itself until the closure, so no pointer is ever left undefined.
  always_comb begin
    for (int list = 0; list < NumLists; list++) begin
      if (state == ScanClose) begin
        next_we[list]    = list_used[close_group][list];
        next_addr[list]  = list_tail[close_group][list];
        next_wdata[list] = list_head[close_group][list];
      end else begin
        next_we[list]    = write_grant && member[list];
        next_addr[list]  = write_tid;
        next_wdata[list] = list_used[stage_group][list]
            ? list_head[stage_group][list] : write_tid;
      end
    end
  end

  assign insert        = write_grant;
  assign insert_tid    = write_tid;
  assign insert_group  = stage_group;
  assign insert_member = member;

  // ---------------------------------------------------------------------------
  // Scan sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ScanIdle;
      write_tid   <= '0;
      close_group <= '0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        ScanIdle: begin
          if (start) begin
            state     <= ScanRun;
            write_tid <= LastTid;
          end
        end

        ScanRun: begin
          if (write_grant) begin
            if (write_tid == '0) begin
              state       <= ScanClose;
              close_group <= '0;
            end else begin
              write_tid <= write_tid - 1'b1;
            end
          end
        end

        ScanClose: begin
          close_group <= close_group + 1'b1;
          if (close_group == GroupCountW'(NumGroups - 1)) begin
            state <= ScanIdle;
            done  <= 1'b1;
          end
        end

        default: state <= ScanIdle;
      endcase
    end
  end

endmodule
