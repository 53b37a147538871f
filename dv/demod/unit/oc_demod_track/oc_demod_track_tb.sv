// =============================================================================
// oc_demod_track_tb.sv : symbol pipeline and demapper unit testbench
// =============================================================================

`timescale 1ns / 1ps

module oc_demod_track_tb;
  import oc_demod_pkg::*;

  `include "oc_demod_ref_dsp.svh"

  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned RegionBeats = 64;
  localparam int unsigned RingBeats = 128;
  localparam int unsigned TestCarriers = 6;
  localparam int unsigned UsedCarriers[TestCarriers] = '{0, 1, 2, 17, 40, 63};

  typedef enum int {
    CaseDetected,
    CaseMissed,
    CaseUnsearched
  } case_kind_e;

  // ===========================================================================
  // Burst cases
  // ===========================================================================
  class burst_case;
    int                carrier;
    int                number;
    int                order;
    case_kind_e        kind;
    int                w;
    burst_t            burst;
    estimate_t         estimate;
    int                beats_total;
    int                cut_at;
    status_e           cut_status;
    int                silent_at;
    int                first_wait;
    logic       [47:0] beats        [];
    int                x_i          [];
    int                x_q          [];
    int                base;
    int                stored;
    status_e           end_status;
    bit                gap_by_sf;
    bit                stop;
    int                z_i          [784];
    int                z_q          [784];
    int                esn0;
    int                full_symbols;
  endclass

  // ===========================================================================
  // Clock, reset and the units
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  oc_demod_cfg_if settings ();
  oc_demod_estimate_if estimate ();
  oc_demod_window_if window ();
  oc_demod_ring_read_if ring ();
  oc_demod_stream_if symbols ();
  oc_demod_stream_if llrs ();
  oc_demod_modcod_if modcod ();

  logic              cur_valid;
  logic [SfTagW-1:0] cur_sf;

  oc_demod_track dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (settings.unit),
      .estimate (estimate.pipeline),
      .window   (window.pipeline),
      .ring     (ring.reader),
      .cur_valid(cur_valid),
      .cur_sf   (cur_sf),
      .stream   (symbols.source)
  );

  oc_demod_demap demap (
      .clk   (clk),
      .rst_n (rst_n),
      .sink  (symbols.sink),
      .modcod(modcod.user),
      .source(llrs.source)
  );

  // ===========================================================================
  // Settings and MODCOD banks
  // ===========================================================================
  modcod_entry_t modcod_table[2][Modcods];

  assign modcod.entry = modcod_table[modcod.bank][modcod.index];
  assign settings.bank_valid = 2'b11;
  assign settings.bank_first = '{default: '0};

  function automatic bit [26:0] entry_word(modcod_entry_t entry);
    return {entry.r2, entry.r1, entry.shift, entry.modulation};
  endfunction

  task automatic randomize_settings();
    config_t value;
    value           = '0;
    value.window    = 4'd8;
    value.threshold = 10'd144;
    value.kp        = ShiftW'($urandom_range(0, 3));
    value.ki        = ShiftW'($urandom_range(4, 8));
    value.pilot     = 16'($urandom);
    value.uw        = {$urandom, $urandom, $urandom, $urandom};
    settings.cfg    = value;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < Modcods; index++) begin
        modcod_entry_t entry;
        entry.modulation = ModulationW'($urandom_range(0, 3));
        entry.shift      = LlrShiftW'($urandom_range(6, 14));
        if ($urandom_range(0, 1)) begin
          entry.r1 = 10'd203;
          entry.r2 = 10'd579;
        end else begin
          entry.r1 = RadiusW'($urandom_range(100, 400));
          entry.r2 = RadiusW'($urandom_range(400, 1023));
        end
        modcod_table[bank][index] = entry;
      end
    end
  endtask

  // ===========================================================================
  // Sample ring
  // ===========================================================================
  logic [ BeatW-1:0] ring_memory      [Carriers] [RingBeats];
  logic [CountW-1:0] stored_count     [Carriers];
  logic [ BeatW-1:0] read_stage;
  logic              read_stage_valid;
  logic              busy;
  int                busy_pair;
  int                ring_reads;
  int                ring_refusals;

  assign window.stored = stored_count;
  logic held_pair;
  int   held_pair_number;

  assign ring.ready = !(busy && (int'(ring.carrier) >> 1) == busy_pair) &&
                      !(held_pair && (int'(ring.carrier) >> 1) == held_pair_number);

  always_ff @(posedge clk) begin
    read_stage_valid <= ring.valid && ring.ready;
    read_stage       <= ring_memory[ring.carrier][ring.addr];
    ring.rsp_valid   <= read_stage_valid;
    ring.data        <= read_stage;
    if (ring.valid && ring.ready) begin
      ring_reads++;
      // The ring keeps the last 128 beats; anything older has been written over
      if (16'(stored_count[ring.carrier] - window.tail[ring.carrier]) > 16'(RingBeats)) begin
        $error("carrier %0d read of a beat already written over", ring.carrier);
      end
    end
    if (ring.valid && !ring.ready) begin
      ring_refusals++;
    end
  end

  assign ring.data_next = '0;

  // The UW engine takes a carrier pair's banks now and then
  bit busy_enable;

  initial begin
    busy      = 1'b0;
    busy_pair = 0;
    forever begin
      @(posedge clk);
      if (busy_enable && $urandom_range(0, 99) < 2) begin
        busy_pair <= int'(UsedCarriers[$urandom_range(0, TestCarriers-1)]) >> 1;
        busy      <= 1'b1;
        repeat ($urandom_range(20, 300)) @(posedge clk);
        busy <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Window ends
  // ===========================================================================
  typedef struct {
    int      carrier;
    int      count;
    status_e status;
  } end_event_t;

  end_event_t end_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      window.end_valid <= 1'b0;
    end else if (end_queue.size() != 0 && $urandom_range(0, 3) != 0) begin
      end_event_t item;
      item = end_queue.pop_front();
      window.end_valid   <= 1'b1;
      window.end_carrier <= CarrierW'(item.carrier);
      window.end_count   <= CountW'(item.count);
      window.end_status  <= item.status;
    end else begin
      window.end_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Estimate array
  // ===========================================================================
  logic      [Carriers-1:0] entry_ready;
  int                       taken         [Carriers];
  int                       published     [Carriers];
  int                       next_order    [Carriers];
  burst_t                   entry_burst   [Carriers];
  estimate_t                entry_estimate[Carriers];
  logic                     entry_searched[Carriers];
  logic      [  CountW-1:0] entry_base    [Carriers];

  // Ready while an entry has been written and not yet taken
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      entry_ready[c] = published[c] != taken[c];
    end
  end

  assign estimate.ready = entry_ready;

  always @(posedge clk) begin
    estimate.rd_burst    <= entry_burst[estimate.rd_carrier];
    estimate.rd_estimate <= entry_estimate[estimate.rd_carrier];
    estimate.rd_searched <= entry_searched[estimate.rd_carrier];
    estimate.rd_base     <= entry_base[estimate.rd_carrier];
    if (estimate.take) begin
      if (!entry_ready[estimate.take_carrier]) begin
        $error("take of carrier %0d without an estimate", estimate.take_carrier);
      end
      taken[estimate.take_carrier] <= taken[estimate.take_carrier] + 1;
    end
  end

  int created[Carriers];

  // Write a carrier's entry once its previous one has been taken
  task automatic publish(burst_case item);
    while (entry_ready[item.carrier] || next_order[item.carrier] != item.order) begin
      @(posedge clk);
    end
    entry_burst[item.carrier]    <= item.burst;
    entry_estimate[item.carrier] <= item.estimate;
    entry_searched[item.carrier] <= (item.kind != CaseUnsearched);
    entry_base[item.carrier]     <= CountW'(item.base);
    published[item.carrier]      <= published[item.carrier] + 1;
    next_order[item.carrier]++;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Case generation
  // ===========================================================================
  burst_case expected     [Carriers] [$];
  int        case_count;
  int        count_by_kind[       3];
  int        cut_count;
  int        tail_unread;

  function automatic void add_case(burst_case item);
    item.order = created[item.carrier]++;
    expected[item.carrier].push_back(item);
    count_by_kind[item.kind]++;
    case_count++;
  endfunction

  function automatic int clip(int value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return value;
  endfunction

  function automatic burst_case new_case(int carrier, int number, int sf);
    burst_case item;
    int p, mu, amplitude, noise, choice;
    real phase, step;
    item = new();
    item.carrier = carrier;
    item.number = number;
    item.w = $urandom_range(0, 8);
    choice = $urandom_range(0, 99);
    item.kind = (choice < 70) ? CaseDetected : (choice < 85) ? CaseMissed : CaseUnsearched;

    item.burst = '0;
    item.burst.tid = TidW'($urandom);
    item.burst.sf = SfW'(sf);
    item.burst.start = StartW'($urandom_range(0, 319));
    item.burst.modcod = ModcodW'($urandom);
    item.burst.epoch = EpochW'($urandom);
    item.burst.class_id = ClassW'($urandom_range(0, 5));
    item.burst.bank = 1'($urandom);
    item.burst.status = StatusOk;

    p = $urandom_range(0, 4 * item.w);
    mu = (item.w == 0) ? 0 : $urandom_range(0, 16) - 8;
    item.estimate = '0;
    item.estimate.detected = (item.kind == CaseDetected);
    item.estimate.metric = Db16W'($urandom);
    item.estimate.timing = TimingW'(16 * (p - 2 * item.w) + mu);
    item.estimate.freq = AngleW'($urandom_range(0, 4000) - 2000);
    item.estimate.phase64 = PhaseW'($urandom);
    item.estimate.t0 = T0W'(16 * (32 - 2 * item.w + p) + mu);
    item.estimate.gain = GainW'($urandom_range(19078, 38156));
    item.estimate.gain_shift = GainShiftW'($urandom_range(12, 18));
    item.estimate.window = WindowW'(item.w);

    item.beats_total = 961 + 2 * item.w;
    item.cut_at = -1;
    item.silent_at = -1;
    item.first_wait = -1;
    item.cut_status = StatusOk;
    if (item.kind == CaseUnsearched) begin
      item.cut_at       = $urandom_range(1, RegionBeats + 2 * item.w - 1);
      item.cut_status   = $urandom_range(0, 1) ? StatusGap : StatusOverrun;
      item.burst.status = item.cut_status;
    end else if (item.kind == CaseDetected && $urandom_range(0, 5) == 0) begin
      item.cut_at     = $urandom_range(RegionBeats + 2 * item.w + 200, item.beats_total - 1);
      item.cut_status = $urandom_range(0, 1) ? StatusGap : StatusOverrun;
    end

    // QPSK with noise, a slow phase turn and now and then clipping
    item.beats = new[item.beats_total];
    item.x_i   = new[2 * item.beats_total];
    item.x_q   = new[2 * item.beats_total];
    amplitude  = ($urandom_range(0, 9) == 0) ? 2500 : $urandom_range(150, 1200);
    noise      = $urandom_range(1, 300);
    // A silent burst has no pilot signal, so its Es/N0 reads -2048
    if ($urandom_range(0, 19) == 0) begin
      amplitude = 0;
      noise     = 0;
    end
    phase = $urandom_range(0, 6283) / 1000.0;
    step  = ($urandom_range(0, 200) - 100) / 20000.0;
    for (int b = 0; b < item.beats_total; b++) begin
      int s_i, s_q;
      s_i = $urandom_range(0, 1) ? amplitude : -amplitude;
      s_q = $urandom_range(0, 1) ? amplitude : -amplitude;
      for (int half = 0; half < 2; half++) begin
        real angle;
        int v_i, v_q;
        angle = phase + step * (2 * b + half);
        v_i = int'(s_i * $cos(angle) - s_q * $sin(angle)) / (half + 1);
        v_q = int'(s_i * $sin(angle) + s_q * $cos(angle)) / (half + 1);
        item.x_i[2*b+half] = clip(v_i + $urandom_range(0, 2 * noise) - noise);
        item.x_q[2*b+half] = clip(v_q + $urandom_range(0, 2 * noise) - noise);
      end
      item.beats[b] = {
        12'(item.x_q[2*b+1]), 12'(item.x_i[2*b+1]), 12'(item.x_q[2*b]), 12'(item.x_i[2*b])
      };
    end

    if (item.kind == CaseDetected) begin
      int symbols_done;
      oc_demod_ref_dsp::track_burst(
          item.x_i, item.x_q, item.w, int'(item.estimate.t0), int'(item.estimate.gain),
          int'(item.estimate.gain_shift), int'(item.estimate.phase64), int'(item.estimate.freq),
          settings.cfg.pilot, int'(settings.cfg.kp), int'(settings.cfg.ki), 2 * item.beats_total,
          item.z_i, item.z_q, symbols_done, item.esn0);
      item.full_symbols = symbols_done;
      if (symbols_done != DataSymbols) begin
        $error("model gives %0d symbols of a full window", symbols_done);
      end
    end
    return item;
  endfunction

  // ===========================================================================
  // Ingest
  // ===========================================================================
  int lo_spacing;
  int hi_spacing;

  task automatic decide(burst_case item);
    repeat ($urandom_range(30, 150)) @(posedge clk);
    if (item.kind == CaseMissed) begin
      item.stop = 1'b1;
    end
    publish(item);
  endtask

  // Hold a carrier's pair near its window's end, so that the burst is still
  // being read when the next window starts
  task automatic hold_pair(int carrier);
    if (!held_pair) begin
      held_pair_number <= carrier >> 1;
      held_pair        <= 1'b1;
      repeat ($urandom_range(500, 900)) @(posedge clk);
      held_pair <= 1'b0;
    end
  endtask

  task automatic run_window(burst_case item);
    int b;
    item.base = int'(stored_count[item.carrier]);
    if (16'(stored_count[item.carrier] - window.tail[item.carrier]) != 0) tail_unread++;
    item.end_status = StatusOk;
    for (b = 0; b < item.beats_total; b++) begin
      if (b == 0 && item.first_wait >= 0) repeat (item.first_wait) @(posedge clk);
      else repeat ($urandom_range(lo_spacing, hi_spacing)) @(posedge clk);
      while (item.silent_at >= 0 && b >= item.silent_at) @(posedge clk);
      if (item.stop) begin
        item.end_status = StatusMissed;
        break;
      end
      if (b == item.cut_at) begin
        item.end_status = item.cut_status;
        break;
      end
      if (16'(stored_count[item.carrier] - window.tail[item.carrier]) >= 16'(RingBeats)) begin
        item.end_status = StatusOverrun;
        break;
      end
      ring_memory[item.carrier][stored_count[item.carrier][6:0]] <= item.beats[b];
      stored_count[item.carrier] <= stored_count[item.carrier] + 1'b1;
      if (b + 40 == item.beats_total && busy_enable && $urandom_range(0, 1)) begin
        fork
          hold_pair(item.carrier);
        join_none
      end
      if (b + 1 == RegionBeats + 2 * item.w) begin
        fork
          decide(item);
        join_none
      end
    end
    @(posedge clk);
    item.stored = b;
    if (b < RegionBeats + 2 * item.w) begin
      if (item.kind != CaseUnsearched) begin
        // A cut that came before the region's end leaves the burst unsearched
        item.kind              = CaseUnsearched;
        item.burst.status      = item.end_status;
        item.estimate.detected = 1'b0;
      end
      fork
        decide(item);
      join_none
    end
    if (item.end_status != StatusOk && item.end_status != StatusMissed) cut_count++;
    end_queue.push_back('{item.carrier, int'(stored_count[item.carrier]), item.end_status});
  endtask

  task automatic run_carrier(int carrier, int windows, int sf);
    for (int number = 0; number < windows; number++) begin
      burst_case item;
      item = new_case(carrier, number, sf);
      add_case(item);
      repeat ($urandom_range(lo_spacing, hi_spacing) * (63 - 2 * item.w)) @(posedge clk);
      run_window(item);
    end
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================
  typedef struct {
    int carrier;
    int d;
    int z_i;
    int z_q;
  } symbol_note_t;

  symbol_note_t symbol_log    [       $];

  int           items_seen;
  int           llrs_seen;
  int           trailers_seen;
  int           errors;
  int           phase_of      [Carriers];
  int           llr_count     [Carriers];
  int           esn0_checked;
  int           silent_bursts;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic status_e header_status(burst_case item);
    case (item.kind)
      CaseDetected: return StatusOk;
      CaseMissed:   return StatusMissed;
      default:      return status_e'(item.burst.status);
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && llrs.valid) begin
      int               carrier;
      burst_case        item;
      logic      [63:0] want;
      carrier = int'(llrs.carrier);
      items_seen++;
      if (expected[carrier].size() == 0) begin
        fail($sformatf("carrier %0d item %0d without a burst", carrier, llrs.kind));
      end else begin
        item = expected[carrier][0];
        case (llrs.kind)
          KindHeader: begin
            burst_t burst;
            burst        = item.burst;
            burst.status = header_status(item);
            if (phase_of[carrier] != 0)
              fail($sformatf("carrier %0d header inside a burst", carrier));
            want = pack_header(burst);
            if (llrs.beat !== want) begin
              fail($sformatf(
                   "carrier %0d burst %0d header %h, expected %h",
                   carrier,
                   item.number,
                   llrs.beat,
                   want
                   ));
            end
            phase_of[carrier]  = 1;
            llr_count[carrier] = 0;
          end
          KindEstimate: begin
            if (phase_of[carrier] != 1)
              fail($sformatf("carrier %0d estimate out of place", carrier));
            want = pack_estimate(item.burst.class_id, item.estimate, item.kind != CaseUnsearched);
            if (llrs.beat !== want) begin
              fail($sformatf(
                   "carrier %0d burst %0d estimate %h, expected %h",
                   carrier,
                   item.number,
                   llrs.beat,
                   want
                   ));
            end
            phase_of[carrier] = 2;
          end
          KindLlr: begin
            int d;
            d = llr_count[carrier];
            if (phase_of[carrier] != 2 || item.kind != CaseDetected) begin
              fail($sformatf("carrier %0d LLR out of place", carrier));
            end else begin
              want = pack_llr(
                DataW'(d),
                oc_demod_ref_dsp::demap(
                  item.z_i[d],
                  item.z_q[d],
                  entry_word(
                    modcod_table[item.burst.bank][item.burst.modcod]))
              );
              if (llrs.beat !== want) begin
                fail($sformatf(
                     "carrier %0d burst %0d symbol %0d: %h, expected %h (z %0d %0d)",
                     carrier,
                     item.number,
                     d,
                     llrs.beat,
                     want,
                     item.z_i[d],
                     item.z_q[d]
                     ));
              end
              foreach (symbol_log[index]) begin
                if (symbol_log[index].carrier == carrier && symbol_log[index].d == d) begin
                  if (symbol_log[index].z_i != item.z_i[d] || symbol_log[index].z_q != item.z_q[d]) begin
                    fail($sformatf(
                         "carrier %0d burst %0d symbol %0d z %0d %0d, expected %0d %0d",
                         carrier,
                         item.number,
                         d,
                         symbol_log[index].z_i,
                         symbol_log[index].z_q,
                         item.z_i[d],
                         item.z_q[d]
                         ));
                  end
                  symbol_log.delete(index);
                  break;
                end
              end
            end
            llr_count[carrier]++;
            llrs_seen++;
          end
          default: begin
            status_e status;
            int      esn0;
            int      symbols;
            if (phase_of[carrier] != 2)
              fail($sformatf("carrier %0d trailer out of place", carrier));
            status  = header_status(item);
            symbols = 0;
            if (item.kind == CaseDetected) begin
              status = item.gap_by_sf ? StatusGap : item.end_status;
              symbols = oc_demod_ref_dsp::symbols_in(
                item.w,
                int'(item.estimate.t0),
                item.gap_by_sf ? int'(16'(stored_count[carrier] - item.base)) : item.stored
              );
              if (item.gap_by_sf ? (llr_count[carrier] > symbols)
                                 : (llr_count[carrier] != symbols)) begin
                fail($sformatf(
                     "carrier %0d burst %0d: %0d LLR beats, expected %0d of %0d beats",
                     carrier,
                     item.number,
                     llr_count[carrier],
                     symbols,
                     item.stored
                     ));
              end
            end
            esn0 = (status == StatusOk) ? item.esn0 : 0;
            if (status == StatusOk) esn0_checked++;
            if (status == StatusOk && esn0 == -2048) silent_bursts++;
            want = pack_trailer(status, Db16W'(esn0), '0, '0);
            if (llrs.beat !== want || llrs.tid !== item.burst.tid ||
                llrs.class_id !== item.burst.class_id || llrs.bank !== item.burst.bank ||
                llrs.status !== status) begin
              fail($sformatf(
                   "carrier %0d burst %0d trailer %h (tid %0d), expected %h (tid %0d)",
                   carrier,
                   item.number,
                   llrs.beat,
                   llrs.tid,
                   want,
                   item.burst.tid
                   ));
            end
            phase_of[carrier] = 0;
            void'(expected[carrier].pop_front());
            trailers_seen++;
          end
        endcase
      end
    end
  end

  // Symbols before the demapper, to tell its faults from the pipeline's
  int symbol_count[Carriers];

  always @(posedge clk) begin
    if (rst_n && symbols.valid) begin
      int        carrier;
      burst_case item;
      carrier = int'(symbols.carrier);
      if (symbols.kind == KindHeader) begin
        symbol_count[carrier] = 0;
      end else if (symbols.kind == KindLlr && expected[carrier].size() != 0) begin
        int d;
        item = expected[carrier][0];
        d = symbol_count[carrier];
        if (int'(symbols.symbol) != d) begin
          fail($sformatf("carrier %0d symbol number %0d, expected %0d", carrier, symbols.symbol, d
               ));
        end
        symbol_count[carrier]++;
        symbol_log.push_back('{carrier, d, int'(symbols.symbol_i), int'(symbols.symbol_q)});
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    while (trailers_seen < case_count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // A carrier falls silent in mid-window and the input moves two superframes
  // on: the open burst ends with GAP, and the window's own end comes later.
  task automatic silent_carrier();
    burst_case item;
    int        carrier;
    carrier = 2;
    item = new_case(carrier, 100, 8'h21);
    while (item.kind != CaseDetected || item.cut_at >= 0) item = new_case(carrier, 100, 8'h21);
    item.silent_at = 400;
    item.gap_by_sf = 1'b1;
    add_case(item);
    item.base = -1;
    fork
      run_window(item);
    join_none
    while (item.base < 0 || stored_count[carrier] - CountW'(item.base) < CountW'(400)) begin
      @(posedge clk);
    end
    repeat (4000) @(posedge clk);
    cur_sf <= 8'h23;
    wait_drained(20_000);
    item.cut_at     = item.silent_at;
    item.cut_status = StatusGap;
    item.silent_at  = -1;
    repeat (2000) @(posedge clk);
  endtask

  // Reset in mid-traffic: every burst in flight is lost without output, and
  // the first window after reset stores its first beat in the first cycle.
  int   resets;
  logic reset_q;

  always @(posedge clk) begin
    reset_q <= !rst_n;
    if (reset_q && !rst_n && (symbols.valid || llrs.valid)) fail("item valid in reset");
  end

  task automatic reset_in_traffic();
    burst_case item;
    fork
      begin
        for (int index = 0; index < TestCarriers; index++) begin
          automatic int carrier = int'(UsedCarriers[index]);
          fork
            run_carrier(carrier, 3, 8'h21);
          join_none
        end
        wait fork;
      end
      repeat ($urandom_range(8000, 20000)) @(posedge clk);
    join_any
    disable fork;

    rst_n     <= 1'b0;
    cur_valid <= 1'b0;
    repeat (5) @(posedge clk);
    resets++;
    held_pair <= 1'b0;
    end_queue.delete();
    symbol_log.delete();
    for (int c = 0; c < Carriers; c++) begin
      expected[c].delete();
      stored_count[c] <= '0;
      published[c]    <= taken[c];
      next_order[c] = 0;
      created[c] = 0;
      phase_of[c] = 0;
    end
    case_count = trailers_seen;
    rst_n     <= 1'b1;
    cur_valid <= 1'b1;

    item = new_case(17, 200, 8'h21);
    item.first_wait = 0;
    add_case(item);
    fork
      run_window(item);
    join_none
    for (int index = 0; index < TestCarriers; index++) begin
      automatic int carrier = int'(UsedCarriers[index]);
      if (carrier != 17) begin
        fork
          run_carrier(carrier, 2, 8'h21);
        join_none
      end
    end
    wait fork;
    wait_drained(100_000);
  endtask

  initial begin
    rst_n = 1'b0;
    cur_valid = 1'b0;
    cur_sf = 8'h20;
    busy_enable = 1'b0;
    held_pair = 1'b0;
    stored_count = '{default: '0};
    randomize_settings();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    cur_valid <= 1'b1;
    @(posedge clk);

    // Back-to-back windows on several carriers, pair banks taken now and then
    lo_spacing  = 5;
    hi_spacing  = 12;
    busy_enable = 1'b1;
    fork
      for (int index = 0; index < TestCarriers; index++) begin
        automatic int carrier = int'(UsedCarriers[index]);
        fork
          run_carrier(carrier, 4, 8'h21);
        join_none
      end
    join
    wait fork;
    wait_drained(200_000);

    // A fast carrier whose ring the symbol pipeline must catch up on
    lo_spacing = 2;
    hi_spacing = 4;
    run_carrier(40, 2, 8'h21);
    wait_drained(100_000);

    lo_spacing = 5;
    hi_spacing = 12;
    reset_in_traffic();

    busy_enable = 1'b0;
    silent_carrier();

    $display("cases %0d (detected %0d, missed %0d, unsearched %0d), cut %0d", case_count,
             count_by_kind[CaseDetected], count_by_kind[CaseMissed], count_by_kind[CaseUnsearched],
             cut_count);
    $display("items %0d, LLR beats %0d, trailers %0d, Es/N0 checked %0d", items_seen, llrs_seen,
             trailers_seen, esn0_checked);
    $display("bursts without signal %0d", silent_bursts);
    $display("ring reads %0d, refused %0d, windows starting with beats unread %0d", ring_reads,
             ring_refusals, tail_unread);
    if (resets == 0) fail("no reset in traffic");
    if (trailers_seen != case_count) begin
      fail("not every burst got its trailer");
      foreach (expected[carrier, index]) begin
        $display("carrier %0d burst %0d kind %0d open, %0d beats stored, end %0d", carrier,
                 expected[carrier][index].number, expected[carrier][index].kind,
                 expected[carrier][index].stored, expected[carrier][index].end_status);
      end
    end
    if (tail_unread == 0) fail("no window started with beats of the last burst unread");
    if (ring_refusals == 0) fail("the ring never refused a read");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
