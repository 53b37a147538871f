// =============================================================================
// tb_oc_demod_uw.sv : UW engine unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_oc_demod_uw;
  import oc_demod_pkg::*;

  `include "oc_demod_ref_dsp.svh"

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned MaxSamples = 4 * WindowMax + 128;
  localparam logic [127:0] ResetUw = 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D;

  typedef enum int {
    ShapeRandom,
    ShapeQuiet,
    ShapeZero,
    ShapeFull,
    ShapeSignal,
    ShapeFaint
  } shape_e;

  // One region as presented, with the model's estimate
  typedef struct {
    logic [CarrierW-1:0] carrier;
    logic [CountW-1:0]   base;
    int                  window;
    logic                skip;
    burst_t              burst;
    int                  re[MaxSamples];
    int                  im[MaxSamples];
    estimate_t           expected;
    int                  best;
  } item_t;

  // Knobs of one phase
  typedef struct {
    int unsigned regions;
    int          window;
    int unsigned skip_percent;
    int unsigned gap_percent;
    int unsigned ring_ready_percent;
    int unsigned take_percent;
    int unsigned carriers;
    shape_e      shape;
  } phase_t;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  oc_demod_cfg_if cfg ();
  oc_demod_region_if region ();
  oc_demod_ring_read_if ring ();
  oc_demod_estimate_if estimate ();

  oc_demod_uw dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .region  (region.engine),
      .ring    (ring.reader),
      .estimate(estimate.engine)
  );

  logic [         127:0] cfg_uw;
  logic [ThresholdW-1:0] cfg_threshold;

  always_comb begin
    cfg.cfg           = '0;
    cfg.cfg.window    = 4'd8;
    cfg.cfg.threshold = cfg_threshold;
    cfg.cfg.uw        = cfg_uw;
    cfg.bank_valid    = '0;
    cfg.bank_first[0] = '0;
    cfg.bank_first[1] = '0;
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int unsigned errors = 0;
  int unsigned compared = 0;
  int unsigned detections = 0;
  int unsigned edge_fractions = 0;
  int unsigned searched_regions = 0;
  int unsigned dones = 0;
  int unsigned cycle = 0;

  item_t       queue                [       $];
  item_t       slot                 [Carriers];
  logic        slot_busy            [Carriers];
  logic        slot_done            [Carriers];
  int unsigned accepted_cycle       [Carriers];
  int unsigned last_done_cycle;
  int unsigned first_done_cycle;
  int unsigned phase_dones;
  int unsigned latency_max;

  phase_t      phase;
  int unsigned next_carrier = 0;
  bit          edge_band = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) cycle++;

  // ===========================================================================
  // Region source
  // ===========================================================================
  function automatic int clip(real value);
    int rounded = int'($floor(value + 0.5));
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  // Linear pulse between QPSK symbols at a half-symbol grid, so that the true
  // position can fall between candidates.
  task automatic make_signal(ref item_t item);
    int    samples = 4 * item.window + 128;
    real   position;
    real   amplitude;
    real   freq;
    real   phase0;
    real   sigma;
    real   symbol_re[-2:66];
    real   symbol_im[-2:66];
    int    seed;
    seed      = $urandom;
    position  = $urandom_range(4 * item.window * 100, 0) / 100.0;
    if (edge_band) begin
      position = $urandom_range(50, 0) / 100.0;
      if ($urandom_range(1, 0)) position = 4 * item.window - position;
    end
    amplitude = $urandom_range(1400, 150);
    freq      = ($urandom_range(2000, 0) - 1000.0) / 100000.0;
    phase0    = $urandom_range(6283, 0) / 1000.0;
    sigma     = amplitude * $urandom_range(60, 5) / 100.0;
    for (int k = -2; k <= 66; k++) begin
      if (k >= 0 && k < UwSymbols) begin
        symbol_re[k] = cfg_uw[2*k] ? -1.0 : 1.0;
        symbol_im[k] = cfg_uw[2*k+1] ? -1.0 : 1.0;
      end else begin
        symbol_re[k] = $urandom_range(1, 0) ? -1.0 : 1.0;
        symbol_im[k] = $urandom_range(1, 0) ? -1.0 : 1.0;
      end
    end
    for (int n = 0; n < samples; n++) begin
      real t = (n - position) / 2.0;
      int  k = int'($floor(t));
      real f = t - k;
      real base_re = 0.0;
      real base_im = 0.0;
      real angle;
      if (k >= -2 && k <= 65) begin
        base_re = (1.0 - f) * symbol_re[k] + f * symbol_re[k+1];
        base_im = (1.0 - f) * symbol_im[k] + f * symbol_im[k+1];
      end
      angle = phase0 + 2.0 * 3.14159265358979 * freq * t;
      item.re[n] = clip(
          amplitude * (base_re * $cos(
              angle
          ) - base_im * $sin(
              angle
          )) + sigma * $dist_normal(
              seed, 0, 1000) / 1000.0
      );
      item.im[n] = clip(
          amplitude * (base_re * $sin(
              angle
          ) + base_im * $cos(
              angle
          )) + sigma * $dist_normal(
              seed, 0, 1000) / 1000.0
      );
    end
  endtask

  task automatic make_item(output item_t item, input shape_e shape, input int window,
                           input int unsigned skip_percent, input int unsigned carriers);
    int samples;
    int range_bits;
    // No carrier count means each region on the next carrier in turn
    if (carriers == 0) begin
      item.carrier = CarrierW'(next_carrier);
      next_carrier++;
    end else begin
      item.carrier = CarrierW'($urandom_range(carriers - 1, 0));
    end
    item.base   = CountW'($urandom);
    item.window = (window < 0) ? $urandom_range(WindowMax, 0) : window;
    item.skip   = ($urandom_range(99, 0) < skip_percent);
    item.burst  = burst_t'({$urandom, $urandom, $urandom});
    samples     = 4 * item.window + 128;
    range_bits  = $urandom_range(12, 1);
    for (int n = 0; n < MaxSamples; n++) begin
      item.re[n] = 0;
      item.im[n] = 0;
    end
    unique case (shape)
      ShapeSignal: make_signal(item);
      ShapeZero:   ;
      ShapeFaint: begin
        // Sparse unit samples keep every metric small, where the curvature
        // of the timing fraction is a few units and its rounding shows
        int spacing = $urandom_range(32, 4);
        for (int n = 0; n < samples; n++) begin
          if ($urandom_range(spacing - 1, 0) == 0) item.re[n] = $urandom_range(1, 0) ? 1 : -1;
          if ($urandom_range(spacing - 1, 0) == 0) item.im[n] = $urandom_range(1, 0) ? 1 : -1;
        end
      end
      ShapeFull: begin
        // Full-scale samples that match or oppose the UW push every sum to its end
        for (int n = 0; n < samples; n++) begin
          item.re[n] = $urandom_range(3, 0) == 0 ? 2047 : -2048;
          item.im[n] = $urandom_range(3, 0) == 0 ? 2047 : -2048;
        end
      end
      default: begin
        if (shape == ShapeQuiet) range_bits = $urandom_range(3, 1);
        for (int n = 0; n < samples; n++) begin
          item.re[n] = $urandom_range((1 << range_bits) - 1, 0) - (1 << (range_bits - 1));
          item.im[n] = $urandom_range((1 << range_bits) - 1, 0) - (1 << (range_bits - 1));
        end
      end
    endcase
    expect_item(item);
  endtask

  // Model estimate from the specification's fixed-point steps
  task automatic expect_item(ref item_t item);
    int samples = 4 * item.window + 128;
    int r_re                            [];
    int r_im                            [];
    bit detected;
    int metric, timing, freq, phase64, t0, gain, gain_shift, best;
    longint metric_best, energy_best;
    item.expected        = '0;
    item.expected.window = WindowW'(item.window);
    item.best            = -1;
    if (item.skip) return;
    r_re = new[samples];
    r_im = new[samples];
    for (int n = 0; n < samples; n++) begin
      r_re[n] = item.re[n];
      r_im[n] = item.im[n];
    end
    oc_demod_ref_dsp::uw_search(r_re, r_im, item.window, cfg_uw, int'(cfg_threshold), detected,
                                metric, timing, freq, phase64, t0, gain, gain_shift, best,
                                metric_best, energy_best);
    item.expected.detected   = detected;
    item.expected.metric     = Db16W'(metric);
    item.expected.timing     = TimingW'(timing);
    item.expected.freq       = AngleW'(freq);
    item.expected.phase64    = PhaseW'(phase64);
    item.expected.t0         = T0W'(t0);
    item.expected.gain       = GainW'(gain);
    item.expected.gain_shift = GainShiftW'(gain_shift);
    item.best                = best;
  endtask

  // Present the queue in order, holding each region until it is taken
  logic source_pause;

  always @(posedge clk) begin
    if (!rst_n) begin
      region.valid <= 1'b0;
    end else begin
      if (region.valid && region.ready) begin
        item_t item;
        item = queue.pop_front();
        if (slot_busy[item.carrier]) begin
          fail($sformatf("carrier %0d taken while its last region is open", item.carrier));
        end
        slot[item.carrier]           = item;
        slot_busy[item.carrier]      = 1'b1;
        slot_done[item.carrier]      = 1'b0;
        accepted_cycle[item.carrier] = cycle;
      end
      if ((!region.valid || region.ready) && !source_pause) begin
        if (queue.size() != 0 && $urandom_range(99, 0) >= phase.gap_percent) begin
          region.valid   <= 1'b1;
          region.carrier <= queue[0].carrier;
          region.base    <= queue[0].base;
          region.window  <= WindowW'(queue[0].window);
          region.skip    <= queue[0].skip;
          region.burst   <= queue[0].burst;
        end else begin
          region.valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Ring model
  // ===========================================================================
  // Each carrier's ring shows the region last taken for it, at its base.
  logic                 read_valid;
  logic [ CarrierW-1:0] read_carrier;
  logic [RingAddrW-1:0] read_addr;

  function automatic logic [BeatW-1:0] beat_of(int carrier, int addr);
    item_t item = slot[carrier];
    int    beat;
    beat = (addr - int'(item.base[RingAddrW-1:0]) + RingDepth) % RingDepth;
    if (!slot_busy[carrier] || item.skip || beat >= 2 * item.window + UwSymbols) begin
      fail($sformatf("read of carrier %0d beat %0d outside its region", carrier, beat));
      return '0;
    end
    return {
      SampleW'(item.im[2*beat+1]),
      SampleW'(item.re[2*beat+1]),
      SampleW'(item.im[2*beat]),
      SampleW'(item.re[2*beat])
    };
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ring.ready     <= 1'b0;
      ring.rsp_valid <= 1'b0;
      read_valid     <= 1'b0;
    end else begin
      ring.ready   <= ($urandom_range(99, 0) < phase.ring_ready_percent);
      read_valid   <= ring.valid && ring.ready;
      read_carrier <= ring.carrier;
      read_addr    <= ring.addr;
      ring.rsp_valid <= read_valid;
      if (read_valid) begin
        ring.data      <= beat_of(read_carrier, read_addr);
        ring.data_next <= beat_of(read_carrier, (read_addr + 1) % RingDepth);
      end
    end
  end

  // ===========================================================================
  // Done and estimate checks
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && region.done) begin
      automatic int carrier = region.done_carrier;
      dones++;
      phase_dones++;
      if (!slot_busy[carrier] || slot_done[carrier]) begin
        fail($sformatf("done for carrier %0d without an open region", carrier));
      end else begin
        slot_done[carrier] = 1'b1;
        if (region.done_detected !== slot[carrier].expected.detected) begin
          fail($sformatf(
               "carrier %0d done_detected %0b, expected %0b",
               carrier,
               region.done_detected,
               slot[carrier].expected.detected
               ));
        end
        if (phase_dones == 1) first_done_cycle = cycle;
        last_done_cycle = cycle;
        if (cycle - accepted_cycle[carrier] > latency_max) begin
          latency_max = cycle - accepted_cycle[carrier];
        end
      end
    end
  end

  // The symbol pipeline's side: read a ready entry, check it, take it
  typedef enum int {
    ReaderIdle,
    ReaderAsked,
    ReaderData,
    ReaderTaken
  } reader_e;

  reader_e     reader;
  int unsigned reader_carrier;

  task automatic check_entry(int carrier);
    item_t     item = slot[carrier];
    estimate_t got = estimate.rd_estimate;
    if (!slot_busy[carrier] || !slot_done[carrier]) begin
      fail($sformatf("entry of carrier %0d ready before its done", carrier));
      return;
    end
    compared++;
    if (estimate.rd_burst !== item.burst || estimate.rd_base !== item.base ||
        estimate.rd_searched !== !item.skip) begin
      fail($sformatf(
           "carrier %0d entry: burst, base or searched differ (searched %0b)",
           carrier,
           estimate.rd_searched
           ));
    end
    if (!item.skip) begin
      searched_regions++;
      if (item.expected.detected) detections++;
      if ((item.best == 0 || item.best == 4 * item.window) && item.window > 0 &&
          item.expected.timing != TimingW'(16 * (item.best - 2 * item.window)))
        edge_fractions++;
      if (got !== item.expected) begin
        fail($sformatf(
             "carrier %0d W %0d best %0d: got det %0b metric %0d timing %0d freq %0d phase %0d t0 %0d gain %0d shift %0d; expected det %0b metric %0d timing %0d freq %0d phase %0d t0 %0d gain %0d shift %0d",
             carrier,
             item.window,
             item.best,
             got.detected,
             got.metric,
             got.timing,
             got.freq,
             got.phase64,
             got.t0,
             got.gain,
             got.gain_shift,
             item.expected.detected,
             item.expected.metric,
             item.expected.timing,
             item.expected.freq,
             item.expected.phase64,
             item.expected.t0,
             item.expected.gain,
             item.expected.gain_shift
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reader                <= ReaderIdle;
      estimate.take         <= 1'b0;
      estimate.rd_carrier   <= '0;
      estimate.take_carrier <= '0;
    end else begin
      estimate.take <= 1'b0;
      unique case (reader)
        ReaderIdle: begin
          if (estimate.ready != '0 && $urandom_range(99, 0) < phase.take_percent) begin
            int pick;
            do pick = $urandom_range(Carriers - 1, 0); while (!estimate.ready[pick]);
            reader_carrier      <= pick;
            estimate.rd_carrier <= CarrierW'(pick);
            reader              <= ReaderAsked;
          end
        end
        ReaderAsked: reader <= ReaderData;
        ReaderData: begin
          check_entry(reader_carrier);
          slot_busy[reader_carrier] = 1'b0;
          estimate.take         <= 1'b1;
          estimate.take_carrier <= CarrierW'(reader_carrier);
          reader                <= ReaderTaken;
        end
        default: begin
          if (!estimate.ready[reader_carrier]) begin
            reader <= ReaderIdle;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic clear_state();
    queue.delete();
    for (int carrier = 0; carrier < Carriers; carrier++) begin
      slot_busy[carrier] = 1'b0;
      slot_done[carrier] = 1'b0;
    end
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    bit          busy;
    do begin
      @(posedge clk);
      busy = (queue.size() != 0) || region.valid;
      for (int carrier = 0; carrier < Carriers; carrier++) busy |= slot_busy[carrier];
      waited++;
    end while (busy && waited < Watchdog);
    if (busy) fail("engine did not drain");
  endtask

  task automatic run_phase(string name, phase_t knobs);
    item_t item;
    phase       = knobs;
    phase_dones = 0;
    latency_max = 0;
    for (int unsigned index = 0; index < knobs.regions; index++) begin
      make_item(item, knobs.shape, knobs.window, knobs.skip_percent, knobs.carriers);
      queue.push_back(item);
    end
    wait_idle();
    $display("phase %s: %0d regions, %0.1f cycles per region, latency up to %0d", name, phase_dones,
             real'(last_done_cycle - first_done_cycle) / (phase_dones - 1), latency_max);
  endtask

  function automatic phase_t knobs(int unsigned regions, int window, shape_e shape);
    phase_t result;
    result.regions            = regions;
    result.window             = window;
    result.skip_percent       = 10;
    result.gap_percent        = 30;
    result.ring_ready_percent = 85;
    result.take_percent       = 50;
    result.carriers           = Carriers;
    result.shape              = shape;
    return result;
  endfunction

  // A hand case: the UW at candidate 2W of a W = 2 region, exact on the
  // grid, needs no model to predict its timing
  task automatic run_hand_case();
    item_t item;
    phase = knobs(1, 2, ShapeZero);
    make_item(item, ShapeZero, 2, 0, 1);
    for (int k = 0; k < UwSymbols; k++) begin
      item.re[4+2*k] = cfg_uw[2*k] ? -1000 : 1000;
      item.im[4+2*k] = cfg_uw[2*k+1] ? -1000 : 1000;
    end
    expect_item(item);
    if (item.best != 4 || item.expected.timing != 0 || !item.expected.detected ||
        item.expected.t0 != 16 * 32) begin
      fail($sformatf("hand case: model gives best %0d timing %0d", item.best, item.expected.timing
           ));
    end
    queue.push_back(item);
    wait_idle();
  endtask

  initial begin
    phase_t throughput;
    rst_n         = 1'b0;
    source_pause  = 1'b0;
    cfg_uw        = ResetUw;
    cfg_threshold = 10'd144;
    phase         = knobs(0, 0, ShapeZero);
    clear_state();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    run_hand_case();
    run_phase("zero", knobs(20, -1, ShapeZero));
    run_phase("signal", knobs(150, -1, ShapeSignal));
    run_phase("random", knobs(150, -1, ShapeRandom));
    run_phase("quiet", knobs(80, -1, ShapeQuiet));
    run_phase("faint", knobs(160, -1, ShapeFaint));

    for (int window = 0; window <= WindowMax; window++) begin
      run_phase($sformatf("signal W=%0d", window), knobs(12, window, ShapeSignal));
    end

    // Within a quarter symbol of either end of the search
    edge_band = 1'b1;
    run_phase("edge", knobs(120, -1, ShapeSignal));
    edge_band = 1'b0;

    // Few carriers, so regions wait behind entries that are not yet taken
    throughput          = knobs(60, -1, ShapeSignal);
    throughput.carriers = 3;
    run_phase("few carriers", throughput);

    // Other UW and threshold, full-scale samples
    cfg_uw        = {$urandom, $urandom, $urandom, $urandom};
    cfg_threshold = ThresholdW'($urandom);
    run_phase("full scale", knobs(40, -1, ShapeFull));
    cfg_uw = '1;
    run_phase("full, UW ones", knobs(20, -1, ShapeFull));
    cfg_threshold = '0;
    run_phase("threshold 0", knobs(20, -1, ShapeRandom));
    cfg_threshold = '1;
    run_phase("threshold max", knobs(40, -1, ShapeSignal));
    cfg_uw                        = ResetUw;
    cfg_threshold                 = 10'd144;

    // Back to back at W = 8 with the ring always ready
    throughput                    = knobs(64, WindowMax, ShapeSignal);
    throughput.skip_percent       = 0;
    throughput.gap_percent        = 0;
    throughput.ring_ready_percent = 100;
    throughput.take_percent       = 100;
    throughput.carriers           = 0;
    run_phase("rate W=8", throughput);
    if (last_done_cycle - first_done_cycle > 40 * (phase_dones - 1)) begin
      fail("back-to-back regions at W = 8 take more than 40 cycles each");
    end
    throughput.window = -1;
    throughput.skip_percent = 20;
    run_phase("rate mixed", throughput);

    // Reset with regions in flight, then carry on
    phase = knobs(0, -1, ShapeSignal);
    for (int index = 0; index < 20; index++) begin
      item_t item;
      make_item(item, ShapeSignal, -1, 10, Carriers);
      queue.push_back(item);
    end
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
    @(posedge clk);
    if (estimate.ready != '0) fail("entries ready after reset");
    run_phase("after reset", knobs(60, -1, ShapeSignal));

    if (errors == 0 && compared == 0) fail("no entry compared");
    if (edge_fractions == 0) fail("no edge candidate with a timing fraction compared");
    $display("%0d entries compared, %0d searched, %0d detected, %0d dones, %0d edge fractions",
             compared, searched_regions, detections, dones, edge_fractions);
    if (errors == 0) begin
      $display("tb_oc_demod_uw: PASS");
    end else begin
      $display("tb_oc_demod_uw: FAIL, %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(Watchdog * 2.5);
    $fatal(1, "tb_oc_demod_uw: watchdog expired");
  end

endmodule
