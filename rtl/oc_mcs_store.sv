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

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // Reports stop from the cycle after a snapshot waits until eight cycles
  // after the last one, so a gap between snapshots does not reopen the port.
  logic [LingerW-1:0] idle_count;
  logic               report_fire;
  logic               lookup_fire;
  logic               access_valid;
  logic               smooth_valid;
  logic               hyst_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count   <= LingerCycles;
      report_ready <= 1'b0;
    end else begin
      if (scan_waiting) begin
        idle_count <= '0;
      end else if (idle_count != LingerCycles) begin
        idle_count <= idle_count + 1'b1;
      end
      report_ready <= !scan_waiting && (idle_count >= LingerCycles - 1'b1);
    end
  end

  // A lookup waits until the last report has been written, so it never
  // needs forwarding.
  assign lookup_ready = !report_ready && !access_valid && !smooth_valid && !hyst_valid;
  assign report_fire  = report_valid && report_ready;
  assign lookup_fire  = lookup_valid && lookup_ready;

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

  assign read_enable = report_fire || lookup_fire;
  assign read_row    = lookup_fire ? row_of(lookup_tid) : row_of(report_tid);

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid <= 1'b0;
    end else begin
      access_valid <= report_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (report_fire) begin
      access_init      <= report_init;
      access_tid       <= report_tid;
      access_report    <= clamp_esn0(acc_t'(report_value) - class_offset(report_class));
      access_shift     <= smooth_shift;
      access_hyst_n    <= hyst_n;
      access_esn0_init <= esn0_init;
    end
  end

  assign access_row = row_of(access_tid);

  // ---------------------------------------------------------------------------
  // Smoothing stage
  // ---------------------------------------------------------------------------
  logic                     smooth_init;
  tid_t                     smooth_tid;
  esn0_t                    smooth_report;
  logic        [ShiftW-1:0] smooth_shift_q;
  run_count_t               smooth_hyst_n;
  esn0_t                    smooth_esn0_init;
  logic                     smooth_from_hyst;
  logic                     smooth_from_last;
  logic                     smooth_from_older;
  row_data_t                smooth_row_data;
  acc_t                     smooth_acc_old;
  logic                     smooth_loaded_old;
  acc_t                     smooth_acc;

  // Write history, newest first
  logic                     last_valid;
  row_addr_t                last_row;
  row_data_t                last_data;
  row_data_t                older_data;

  // Hysteresis stage registers used for forwarding
  record_sel_t              hyst_sel;
  row_addr_t                hyst_row;
  acc_t                     hyst_acc;
  logic                     hyst_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smooth_valid <= 1'b0;
    end else begin
      smooth_valid <= access_valid;
    end
  end

  // Forwarding selects are decided one stage early against the reports that
  // will then sit in the hysteresis stage and the write history.
  always_ff @(posedge clk) begin
    if (access_valid) begin
      smooth_init       <= access_init;
      smooth_tid        <= access_tid;
      smooth_report     <= access_report;
      smooth_shift_q    <= access_shift;
      smooth_hyst_n     <= access_hyst_n;
      smooth_esn0_init  <= access_esn0_init;
      smooth_from_hyst  <= smooth_valid && (smooth_tid == access_tid);
      smooth_from_last  <= hyst_valid && (hyst_row == access_row);
      smooth_from_older <= last_valid && (last_row == access_row);
    end
  end

  always_comb begin
    if (smooth_from_last) begin
      smooth_row_data = last_data;
    end else if (smooth_from_older) begin
      smooth_row_data = older_data;
    end else begin
      smooth_row_data = read_data_q;
    end

    if (smooth_from_hyst) begin
      smooth_acc_old    = hyst_acc;
      smooth_loaded_old = hyst_loaded;
    end else begin
      smooth_acc_old    = smooth_row_data[record_sel_t'(smooth_tid)].acc;
      smooth_loaded_old = smooth_row_data[record_sel_t'(smooth_tid)].loaded;
    end

    // acc + R - (acc >>> a) as one three-input add
    if (smooth_init) begin
      smooth_acc = '0;
    end else if (smooth_loaded_old) begin
      smooth_acc = smooth_acc_old + acc_t'(smooth_report) - (smooth_acc_old >>> smooth_shift_q);
    end else begin
      smooth_acc = acc_t'(smooth_report) <<< smooth_shift_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Hysteresis stage
  // ---------------------------------------------------------------------------
  logic                    hyst_init;
  run_count_t              hyst_n_q;
  esn0_t                   hyst_esn0_init;
  logic       [ShiftW-1:0] hyst_shift;
  row_data_t               hyst_row_data;
  logic                    hyst_from_last;
  row_data_t               hyst_base;
  record_t                 hyst_old;
  record_t                 hyst_new;
  esn0_t                   held_old;
  esn0_t                   run_min_old;
  esn0_t                   smoothed;
  logic       [   HystW:0] run_next;
  logic       [   HystW:0] run_limit;
  esn0_t                   run_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hyst_valid <= 1'b0;
    end else begin
      hyst_valid <= smooth_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (smooth_valid) begin
      hyst_init      <= smooth_init;
      hyst_sel       <= record_sel_t'(smooth_tid);
      hyst_row       <= row_of(smooth_tid);
      hyst_acc       <= smooth_acc;
      hyst_loaded    <= !smooth_init;
      hyst_shift     <= smooth_shift_q;
      hyst_n_q       <= smooth_hyst_n;
      hyst_esn0_init <= smooth_esn0_init;
      hyst_row_data  <= smooth_row_data;
      hyst_from_last <= hyst_valid && (hyst_row == row_of(smooth_tid));
    end
  end

  always_comb begin
    hyst_base   = hyst_from_last ? last_data : hyst_row_data;
    hyst_old    = hyst_base[hyst_sel];
    held_old    = hyst_old.held;
    run_min_old = hyst_old.run_min;
    smoothed    = clamp_esn0(hyst_acc >>> hyst_shift);

    // A hyst_n of 0 acts as 1
    run_next    = {1'b0, hyst_old.run_count} + 1'b1;
    run_limit   = (hyst_n_q == '0) ? (HystW + 1)'(1) : {1'b0, hyst_n_q};

    if (hyst_old.run_count == '0 || smoothed < run_min_old) begin
      run_low = smoothed;
    end else begin
      run_low = run_min_old;
    end

    hyst_new        = hyst_old;
    hyst_new.acc    = hyst_acc;
    hyst_new.loaded = hyst_loaded;
    if (hyst_init) begin
      hyst_new.held      = hyst_esn0_init;
      hyst_new.run_count = '0;
      hyst_new.run_min   = '0;
    end else if (smoothed <= held_old) begin
      hyst_new.held      = smoothed;
      hyst_new.run_count = '0;
    end else if (run_next >= run_limit) begin
      hyst_new.held      = run_low;
      hyst_new.run_count = '0;
    end else begin
      hyst_new.run_count = run_count_t'(run_next);
      hyst_new.run_min   = run_low;
    end

    write_data           = hyst_base;
    write_data[hyst_sel] = hyst_new;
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
      last_row  <= hyst_row;
      last_data <= write_data;
    end
    if (last_valid) begin
      older_data <= last_data;
    end
  end

endmodule
