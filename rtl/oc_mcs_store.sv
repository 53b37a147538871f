// =============================================================================
// oc_mcs_store.sv : Es/N0 state store and report pipeline
// =============================================================================

module oc_mcs_store
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic  [ShiftW-1:0] smooth_shift,
    input logic  [ HystW-1:0] hyst_n,
    input esn0_t              esn0_init,

    // Reports and logon initialisation
    input  logic   report_valid,
    output logic   report_ready,
    input  logic   report_init,
    input  tid_t   report_tid,
    input  class_t report_class,
    input  esn0_t  report_value,

    // Held value lookup, two cycles after lookup_valid
    input  logic  scan_waiting,
    output logic  lookup_ready,
    input  logic  lookup_valid,
    input  tid_t  lookup_tid,
    output esn0_t lookup_held
);

  // ---------------------------------------------------------------------------
  // Record layout
  // ---------------------------------------------------------------------------
  // Four 48-bit records share a 192-bit row, which maps onto three 64-bit
  // register file macros side by side.
  localparam int unsigned MaxShift = (1 << ShiftW) - 1;
  localparam int unsigned AccW = Esn0W + MaxShift;
  localparam int unsigned RowRecords = 4;
  localparam int unsigned RecordSelW = $clog2(RowRecords);
  localparam int unsigned Rows = (Terminals + RowRecords - 1) / RowRecords;
  localparam int unsigned RowAddrW = $clog2(Rows);
  localparam int unsigned LingerW = 4;
  localparam logic [LingerW-1:0] LingerCycles = 4'd8;

  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [RowAddrW-1:0] row_addr_t;
  typedef logic [RecordSelW-1:0] record_sel_t;
  typedef logic [HystW-1:0] run_count_t;

  typedef struct packed {
    acc_t       acc;
    esn0_t      held;
    logic       loaded;
    run_count_t run_count;
    esn0_t      run_min;
  } record_t;

  typedef record_t [RowRecords-1:0] row_data_t;

  function automatic row_addr_t row_of(tid_t tid);
    return row_addr_t'(tid >> RecordSelW);
  endfunction

  function automatic esn0_t clamp_esn0(acc_t value);
    if (value > acc_t'(2 ** (Esn0W - 1) - 1)) begin
      return esn0_t'(2 ** (Esn0W - 1) - 1);
    end else if (value < -acc_t'(2 ** (Esn0W - 1))) begin
      return esn0_t'(-(2 ** (Esn0W - 1)));
    end
    return esn0_t'(value);
  endfunction

  function automatic acc_t class_offset(class_t measured_class);
    if (measured_class < class_t'(NumClasses)) begin
      return acc_t'(ClassOffsetQ4[measured_class]);
    end
    return '0;
  endfunction

  // acc + R - (acc >>> a) as one three-input add
  function automatic acc_t smooth_step(acc_t acc, logic loaded, esn0_t report,
                                       logic [ShiftW-1:0] shift);
    if (loaded) begin
      return acc + acc_t'(report) - (acc >>> shift);
    end
    return acc_t'(report) <<< shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // Reports stop from the cycle after a snapshot waits until eight cycles
  // after the last one, so a gap between snapshots does not reopen the port.
  logic [LingerW-1:0] idle_count;
  logic               report_ready_next;
  logic               report_fire;
  logic               lookup_fire;
  logic               access_valid;
  logic               smooth_valid;
  logic               level_valid;
  logic               hyst_valid;

  assign report_ready_next = !scan_waiting && (idle_count >= LingerCycles - 1'b1);

  // A lookup waits until the last report has been written, so it never
  // needs forwarding. The condition is registered from the next state of the
  // pipeline to keep the stage valids off the read address.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count   <= LingerCycles;
      report_ready <= 1'b0;
      lookup_ready <= 1'b1;
    end else begin
      if (scan_waiting) begin
        idle_count <= '0;
      end else if (idle_count != LingerCycles) begin
        idle_count <= idle_count + 1'b1;
      end
      report_ready <= report_ready_next;
      lookup_ready <= !report_ready_next && !report_fire && !access_valid && !smooth_valid &&
          !level_valid;
    end
  end

  assign report_fire = report_valid && report_ready;
  assign lookup_fire = lookup_valid && lookup_ready;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  logic      read_enable;
  row_addr_t read_row;
  row_data_t read_data;
  logic      read_issued;
  row_data_t read_data_q;
  logic      write_enable;
  row_addr_t write_row;
  row_data_t write_data;

  // Reports and lookups never share a cycle, so the registered report_ready
  // selects the address.
  assign read_enable = report_fire || lookup_fire;
  assign read_row    = report_ready ? row_of(report_tid) : row_of(lookup_tid);

  oc_ram_1r1w #(
      .Depth(Rows),
      .Width($bits(row_data_t))
  ) u_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_row),
      .rdata(read_data),
      .we   (write_enable),
      .waddr(write_row),
      .wdata(write_data)
  );

  // Read data is registered once more because the macro bank select adds a
  // deep mux after the register files.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued <= 1'b0;
    end else begin
      read_issued <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issued) begin
      read_data_q <= read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan lookup
  // ---------------------------------------------------------------------------
  record_sel_t lookup_sel_1;
  record_sel_t lookup_sel_2;

  always_ff @(posedge clk) begin
    lookup_sel_1 <= record_sel_t'(lookup_tid);
    lookup_sel_2 <= lookup_sel_1;
  end

  assign lookup_held = read_data_q[lookup_sel_2].held;

  // ---------------------------------------------------------------------------
  // Access stage
  // ---------------------------------------------------------------------------
  logic                    access_init;
  tid_t                    access_tid;
  esn0_t                   access_report;
  logic       [ShiftW-1:0] access_shift;
  run_count_t              access_hyst_n;
  esn0_t                   access_esn0_init;
  row_addr_t               access_row;
  logic                    access_row_match_3;

  // Pipeline registers used for forwarding
  tid_t                    smooth_tid;
  tid_t                    level_tid;
  logic                    last_valid;
  row_addr_t               last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid <= 1'b0;
    end else begin
      access_valid <= report_fire;
    end
  end

  // The row match with the report three ahead is taken while that report is
  // still in the level stage, so the write address register drives no compare.
  always_ff @(posedge clk) begin
    if (report_fire) begin
      access_init        <= report_init;
      access_tid         <= report_tid;
      access_report      <= clamp_esn0(acc_t'(report_value) - class_offset(report_class));
      access_shift       <= smooth_shift;
      access_hyst_n      <= hyst_n;
      access_esn0_init   <= esn0_init;
      access_row_match_3 <= level_valid && (row_of(level_tid) == row_of(report_tid));
    end
  end

  assign access_row = row_of(access_tid);

  // ---------------------------------------------------------------------------
  // Smoothing stage
  // ---------------------------------------------------------------------------
  logic                        smooth_init;
  esn0_t                       smooth_report;
  logic       [    ShiftW-1:0] smooth_shift_q;
  run_count_t                  smooth_hyst_n;
  esn0_t                       smooth_esn0_init;
  logic                        access_tid_match_1;
  logic                        access_tid_match_2;
  logic                        access_tid_match;
  logic                        access_row_match_1;
  logic                        access_row_match_2;
  logic                        access_row_match_4;
  logic                        smooth_acc_level;
  logic                        smooth_acc_hyst;
  logic       [RowRecords-1:0] smooth_acc_last;
  logic       [RowRecords-1:0] smooth_acc_older;
  logic       [RowRecords-1:0] smooth_acc_read;
  logic       [RowRecords-1:0] access_record;
  logic                        access_pick_last;
  logic                        access_pick_older;
  logic                        access_pick_read;
  logic                        smooth_row_last;
  logic                        smooth_row_older;
  logic                        smooth_row_match_1;
  logic                        smooth_row_match_2;
  acc_t                        level_next;
  row_data_t                   smooth_row_data;
  acc_t                        smooth_acc_old;
  logic                        smooth_loaded_old;
  acc_t                        smooth_acc_next;
  acc_t                        smooth_acc;

  // Write history, newest first
  row_data_t                   last_data;
  row_data_t                   older_data;

  // Level and hysteresis stage registers used for forwarding
  acc_t                        level_acc;
  logic                        level_loaded;
  acc_t                        hyst_acc;
  logic                        hyst_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smooth_valid <= 1'b0;
    end else begin
      smooth_valid <= access_valid;
    end
  end

  // Matches with the four reports ahead are taken one stage early, against
  // where those reports will be when this one smooths. A report one or two
  // ahead of the same terminal passes its accumulator directly. A report
  // three or four ahead in the same row has written its whole row, which then
  // holds the newest copy of every record in it. The accumulator selects are
  // kept apart from the row selects so that the smoothing add does not wait
  // on the fan-out of the row mux.
  assign access_tid_match_1 = smooth_valid && (smooth_tid == access_tid);
  assign access_tid_match_2 = level_valid && (level_tid == access_tid);
  assign access_row_match_1 = smooth_valid && (row_of(smooth_tid) == access_row);
  assign access_row_match_2 = level_valid && (row_of(level_tid) == access_row);
  assign access_row_match_4 = last_valid && (last_row == access_row);
  assign access_tid_match   = access_tid_match_1 || access_tid_match_2;
  assign access_record      = RowRecords'(1) << record_sel_t'(access_tid);
  assign access_pick_last   = !access_tid_match && access_row_match_3;
  assign access_pick_older  = !access_tid_match && !access_row_match_3 && access_row_match_4;
  assign access_pick_read   = !access_tid_match && !access_row_match_3 && !access_row_match_4;

  always_ff @(posedge clk) begin
    if (access_valid) begin
      smooth_init        <= access_init;
      smooth_tid         <= access_tid;
      smooth_report      <= access_report;
      smooth_shift_q     <= access_shift;
      smooth_hyst_n      <= access_hyst_n;
      smooth_esn0_init   <= access_esn0_init;
      smooth_acc_level   <= access_tid_match_1;
      smooth_acc_hyst    <= !access_tid_match_1 && access_tid_match_2;
      smooth_acc_last    <= access_pick_last ? access_record : '0;
      smooth_acc_older   <= access_pick_older ? access_record : '0;
      smooth_acc_read    <= access_pick_read ? access_record : '0;
      smooth_row_last    <= access_row_match_3;
      smooth_row_older   <= !access_row_match_3 && access_row_match_4;
      smooth_row_match_1 <= access_row_match_1;
      smooth_row_match_2 <= access_row_match_2;
    end
  end

  // The report just ahead of the same terminal is fed back through an add of
  // its own, because that path is the one-cycle recurrence. The other sources
  // are one-hot by record and pass an AND-OR ahead of the second add.
  always_comb begin
    smooth_acc_old    = smooth_acc_hyst ? hyst_acc : '0;
    smooth_loaded_old = smooth_acc_hyst && hyst_loaded;
    for (int unsigned r = 0; r < RowRecords; r++) begin
      if (smooth_acc_last[r]) begin
        smooth_acc_old |= last_data[r].acc;
        smooth_loaded_old |= last_data[r].loaded;
      end
      if (smooth_acc_older[r]) begin
        smooth_acc_old |= older_data[r].acc;
        smooth_loaded_old |= older_data[r].loaded;
      end
      if (smooth_acc_read[r]) begin
        smooth_acc_old |= read_data_q[r].acc;
        smooth_loaded_old |= read_data_q[r].loaded;
      end
    end

    level_next = smooth_step(level_acc, level_loaded, smooth_report, smooth_shift_q);
    smooth_acc_next = smooth_step(smooth_acc_old, smooth_loaded_old, smooth_report, smooth_shift_q);

    if (smooth_init) begin
      smooth_acc = '0;
    end else if (smooth_acc_level) begin
      smooth_acc = level_next;
    end else begin
      smooth_acc = smooth_acc_next;
    end

    if (smooth_row_last) begin
      smooth_row_data = last_data;
    end else if (smooth_row_older) begin
      smooth_row_data = older_data;
    end else begin
      smooth_row_data = read_data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Level stage
  // ---------------------------------------------------------------------------
  logic                    level_init;
  logic       [ShiftW-1:0] level_shift;
  run_count_t              level_hyst_n;
  esn0_t                   level_esn0_init;
  row_data_t               level_row_data;
  logic                    level_from_last;
  logic                    level_row_match_1;
  logic                    level_tid_match_1;
  row_data_t               level_base;
  esn0_t                   level_smoothed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= smooth_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (smooth_valid) begin
      level_init        <= smooth_init;
      level_tid         <= smooth_tid;
      level_acc         <= smooth_acc;
      level_loaded      <= !smooth_init;
      level_shift       <= smooth_shift_q;
      level_hyst_n      <= smooth_hyst_n;
      level_esn0_init   <= smooth_esn0_init;
      level_row_data    <= smooth_row_data;
      level_from_last   <= smooth_row_match_2;
      level_row_match_1 <= smooth_row_match_1;
      level_tid_match_1 <= smooth_acc_level;
    end
  end

  assign level_base     = level_from_last ? last_data : level_row_data;
  assign level_smoothed = clamp_esn0(level_acc >>> level_shift);

  // ---------------------------------------------------------------------------
  // Hysteresis stage
  // ---------------------------------------------------------------------------
  logic                  hyst_init;
  record_sel_t           hyst_sel;
  row_addr_t             hyst_row;
  row_addr_t             hyst_row_copy;
  esn0_t                 hyst_smoothed;
  logic        [HystW:0] hyst_limit;
  esn0_t                 hyst_esn0_init;
  row_data_t             hyst_row_data;
  record_t               hyst_stored;
  logic                  hyst_from_last;
  logic                  hyst_tid_match_1;
  record_t               last_new;
  row_data_t             hyst_base;
  record_t               hyst_old;
  record_t               hyst_new;
  logic        [HystW:0] run_next;
  esn0_t                 run_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hyst_valid <= 1'b0;
    end else begin
      hyst_valid <= level_valid;
    end
  end

  // The row written two ahead is merged on the way in, and the one written
  // just ahead is taken from last_data in the stage itself. The old record is
  // picked a stage early, and only a report of the same terminal just ahead
  // replaces it, so the decision does not wait on the row mux. A hyst_n of 0
  // acts as 1.
  always_ff @(posedge clk) begin
    if (level_valid) begin
      hyst_init        <= level_init;
      hyst_sel         <= record_sel_t'(level_tid);
      hyst_row         <= row_of(level_tid);
      hyst_acc         <= level_acc;
      hyst_loaded      <= level_loaded;
      hyst_smoothed    <= level_smoothed;
      hyst_limit       <= (level_hyst_n == '0) ? (HystW + 1)'(1) : {1'b0, level_hyst_n};
      hyst_esn0_init   <= level_esn0_init;
      hyst_row_data    <= level_base;
      hyst_stored      <= level_base[record_sel_t'(level_tid)];
      hyst_from_last   <= level_row_match_1;
      hyst_tid_match_1 <= level_tid_match_1;
    end
  end

  always_comb begin
    hyst_base = hyst_from_last ? last_data : hyst_row_data;
    hyst_old  = hyst_tid_match_1 ? last_new : hyst_stored;
    run_next  = {1'b0, hyst_old.run_count} + 1'b1;

    if (hyst_old.run_count == '0 || hyst_smoothed < hyst_old.run_min) begin
      run_low = hyst_smoothed;
    end else begin
      run_low = hyst_old.run_min;
    end

    hyst_new        = hyst_old;
    hyst_new.acc    = hyst_acc;
    hyst_new.loaded = hyst_loaded;
    if (hyst_init) begin
      hyst_new.held      = hyst_esn0_init;
      hyst_new.run_count = '0;
      hyst_new.run_min   = '0;
    end else if (hyst_smoothed <= hyst_old.held) begin
      hyst_new.held      = hyst_smoothed;
      hyst_new.run_count = '0;
    end else if (run_next >= hyst_limit) begin
      hyst_new.held      = run_low;
      hyst_new.run_count = '0;
    end else begin
      hyst_new.run_count = run_count_t'(run_next);
      hyst_new.run_min   = run_low;
    end

    write_data           = hyst_base;
    write_data[hyst_sel] = hyst_new;
  end

  // A second copy of the write row feeds the write history, so that the
  // write address drives only the macros. It loads in every cycle, which
  // keeps synthesis from merging it with the first.
  always_ff @(posedge clk) begin
    hyst_row_copy <= row_of(level_tid);
  end

  assign write_enable = hyst_valid;
  assign write_row    = hyst_row;

  // ---------------------------------------------------------------------------
  // Write history
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= hyst_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hyst_valid) begin
      last_row  <= hyst_row_copy;
      last_data <= write_data;
      last_new  <= hyst_new;
    end
    if (last_valid) begin
      older_data <= last_data;
    end
  end

endmodule
