// =============================================================================
// oc_demod_tests_targets.svh : detection, estimation, soft output and load
// =============================================================================

// -----------------------------------------------------------------------------
// Common base: class-0 carriers filled with bursts at given Es/N0 values
// -----------------------------------------------------------------------------
// Twelve class-0 carriers take 0.48 beats a cycle, the most below the input
// limit of 0.512.
class oc_demod_target_test extends oc_demod_test;

  int unsigned carriers     = 12;
  int unsigned check_target = 1;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  function void class0_plan(int unsigned span, real level_db);
    void'($value$plusargs("CARRIERS=%d", carriers));
    void'($value$plusargs("TARGET=%d", check_target));
    env.plan.clear();
    for (int c = 0; c < int'(carriers); c++) begin
      env.plan.class_of[c*5] = 0;
      env.channel.set_level(c * 5, level_db);
    end
    env.plan.span_slots = span;
    env.plan.fill       = 100;
  endfunction

  // Allowed count of n events at one in a thousand
  static function int unsigned per_thousand(int unsigned n);
    return n / 1000;
  endfunction

  // A figure from fewer bursts than its target needs is no result. With
  // +TARGET=0 a shortened run says so and checks the rest.
  function bit enough(int unsigned bursts, int unsigned minimum);
    if (bursts >= minimum) return 1;
    if (check_target)
      tb_error(tb_test_name, $sformatf("%0d bursts measured, the target needs %0d", bursts,
                                       minimum));
    else
      $display("%s: target not checked, %0d bursts are below the %0d it needs", tb_test_name,
               bursts, minimum);
    return 0;
  endfunction

endclass

// -----------------------------------------------------------------------------
// Detection at 0 dB
// -----------------------------------------------------------------------------
class oc_demod_test_detect extends oc_demod_target_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    class0_plan(16, 0.0);
    env.plan.esn0_db = '{0.0};
    superframes      = 6;
    tb_max_cycles    = 12_000_000;
  endfunction

  virtual function void check();
    int unsigned missed;
    missed = env.measure.present - env.measure.detected;
    tb_figure("detect_missed_0dB", $sformatf("%0d of %0d bursts", missed, env.measure.present));
    if (enough(env.measure.present, 1000) && missed > per_thousand(env.measure.present))
      tb_error("detect", $sformatf("%0d of %0d bursts missed at 0 dB", missed,
                                   env.measure.present));
  endfunction

endclass

// -----------------------------------------------------------------------------
// False detection on noise-only windows
// -----------------------------------------------------------------------------
class oc_demod_test_false_detect extends oc_demod_target_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    class0_plan(16, 0.0);
    env.plan.empty = 100;
    superframes    = 6;
    tb_max_cycles  = 12_000_000;
  endfunction

  virtual function void check();
    tb_figure("false_detect_noise", $sformatf("%0d of %0d windows", env.measure.false_detections,
                                              env.measure.noise_windows));
    if (enough(env.measure.noise_windows, 1000) &&
        env.measure.false_detections > per_thousand(env.measure.noise_windows))
      tb_error("false_detect", $sformatf("%0d false detections in %0d noise windows",
                                         env.measure.false_detections,
                                         env.measure.noise_windows));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Timing and frequency estimates at 6 dB
// -----------------------------------------------------------------------------
class oc_demod_test_estimation extends oc_demod_target_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    class0_plan(16, 6.0);
    env.plan.esn0_db = '{6.0};
    superframes      = 4;
    tb_max_cycles    = 8_000_000;
  endfunction

  virtual function void check();
    real timing;
    real freq;
    timing = env.measure.rms("timing_6.0");
    freq   = env.measure.rms("freq_6.0");
    tb_figure("timing_rms_6dB_symbol", $sformatf("%0.4f (%0d bursts)", timing,
                                                 env.measure.samples("timing_6.0")));
    tb_figure("freq_rms_6dB_of_symbol_rate", $sformatf("%0.6f (%0d bursts)", freq,
                                                       env.measure.samples("freq_6.0")));
    if (!enough(env.measure.detected, 500)) return;
    if (timing > 0.05) tb_error("estimation", $sformatf("timing RMS %0.4f symbol", timing));
    if (freq > 1.0e-3) tb_error("estimation", $sformatf("frequency RMS %0.6f", freq));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Es/N0 estimate from 0 to 15 dB
// -----------------------------------------------------------------------------
class oc_demod_test_esn0_sweep extends oc_demod_target_test;

  real points[$] = '{0.0, 3.0, 6.0, 9.0, 12.0, 15.0};

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    class0_plan(32, 15.0);
    env.plan.esn0_db = points;
    superframes      = 6;
    tb_max_cycles    = 12_000_000;
  endfunction

  virtual function void check();
    foreach (points[i]) begin
      string name;
      real   error;
      name  = {"esn0_", oc_demod_measure::esn0_name(points[i])};
      error = env.measure.mean(name);
      tb_figure({"esn0_mean_error_", oc_demod_measure::esn0_name(points[i]), "dB"},
                $sformatf("%0.2f, standard error %0.2f (%0d bursts)", error,
                          env.measure.mean_error(name), env.measure.samples(name)));
      if (enough(env.measure.samples(name), 300) && (error > 0.5 || error < -0.5))
        tb_error("esn0", $sformatf("mean error %0.2f dB at %0.1f dB", error, points[i]));
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// LLR-sign bit error rate 1 dB above the ideal receiver's 1e-2 point
// -----------------------------------------------------------------------------
class oc_demod_test_ber extends oc_demod_target_test;

  int unsigned modulation;
  real         theory_db;

  function new(oc_demod_env env, int unsigned modulation);
    super.new(env);
    this.modulation = modulation;
  endfunction

  // Coherent max-log bit decisions on the same labelled points in AWGN
  function real ideal_ber(real esn0_db, int unsigned symbols);
    real         point_i[16];
    real         point_q[16];
    int unsigned bits;
    int unsigned count;
    real         deviation;
    longint      errors;

    bits      = oc_demod_channel::label_bits(modulation);
    count     = 1 << bits;
    deviation = $sqrt(0.5 / db_to_ratio(esn0_db));
    for (int label = 0; label < int'(count); label++)
      oc_demod_channel::map(modulation, byte'(label), 203, 579, point_i[label], point_q[label]);
    errors = 0;
    for (int unsigned n = 0; n < symbols; n++) begin
      int  label;
      real z_i;
      real z_q;
      label = $urandom % count;
      z_i   = point_i[label] + deviation * env.channel.gauss();
      z_q   = point_q[label] + deviation * env.channel.gauss();
      for (int b = 0; b < int'(bits); b++) begin
        real best0;
        real best1;
        best0 = 1.0e9;
        best1 = 1.0e9;
        for (int s = 0; s < int'(count); s++) begin
          real distance;
          distance = (z_i - point_i[s]) ** 2 + (z_q - point_q[s]) ** 2;
          if ((s >> b) & 1) begin
            if (distance < best1) best1 = distance;
          end else if (distance < best0) best0 = distance;
        end
        if ((best1 < best0) != ((label >> b) & 1)) errors++;
      end
    end
    return real'(errors) / (real'(symbols) * bits);
  endfunction

  // Es/N0 of the ideal receiver at a bit error rate of 1e-2, by bisection
  function real theory_point();
    real low;
    real high;
    low  = -2.0;
    high = 25.0;
    repeat (14) begin
      real middle;
      middle = (low + high) / 2.0;
      if (ideal_ber(middle, 30_000) > 0.01) low = middle;
      else high = middle;
    end
    return (low + high) / 2.0;
  endfunction

  virtual function void set_defaults();
    string name;
    name      = oc_demod_measure::modulation_name(modulation);
    theory_db = theory_point();
    tb_figure({"ber_theory_1e-2_", name, "_dB"}, $sformatf("%0.2f", theory_db));

    // Q(x) = 0.01 at x = 2.3263, Es/N0 = x^2 for Gray QPSK
    if (modulation == 0 && (theory_db < 7.13 || theory_db > 7.53))
      tb_error("ber", $sformatf("ideal QPSK reaches 1e-2 at %0.2f dB, not 7.33 dB", theory_db));

    class0_plan(28, theory_db + 1.0);
    env.plan.esn0_db = '{theory_db + 1.0};
    env.plan.modcods = '{modulation};
    superframes      = 6;
    tb_max_cycles    = 8_000_000;
  endfunction

  // A small LLR shift leaves almost no LLR at 0
  virtual task configure();
    env.set_modcods(4, 4, 4);
  endtask

  virtual function void check();
    string key;
    string name;
    real   ber;
    name = oc_demod_measure::modulation_name(modulation);
    key  = {name, "_", oc_demod_measure::esn0_name(theory_db + 1.0)};
    ber  = env.measure.ber(key);
    tb_figure({"ber_", name, "_at_theory_plus_1dB"},
              $sformatf("%0.5f, standard error %0.5f, at %0.2f dB (%0d bursts, %0d bits)", ber,
                        env.measure.mean_error({"burst_ber_", key}), theory_db + 1.0,
                        env.measure.samples({"burst_ber_", key}),
                        env.measure.bits.exists(key) ? env.measure.bits[key] : 0));
    if (ber < 0.0) tb_error("ber", "no LLR beat measured");
    else if (enough(env.measure.samples({"burst_ber_", key}), 1000) && ber > 0.01)
      tb_error("ber", $sformatf("%s bit error rate %0.5f at %0.2f dB, 1 dB above theory", name,
                                ber, theory_db + 1.0));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Worst mixes for the rings, with an offset between the classes' slots
// -----------------------------------------------------------------------------
class oc_demod_test_worst_mix extends oc_demod_test;

  int unsigned counts[6];
  string       name;

  function new(oc_demod_env env, string name, int unsigned counts[6]);
    super.new(env);
    this.name   = name;
    this.counts = counts;
  endfunction

  virtual function void set_defaults();
    int unsigned offset;
    env.plan.assign_classes(counts);
    env.plan.span_slots = 64;
    env.plan.fill       = 100;
    env.plan.esn0_db    = '{15.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    offset = 0;
    void'($value$plusargs("OFFSET=%d", offset));
    for (int k = 1; k < 6; k++) env.samples.class_delay[k] = offset;
    superframes   = 1;
    lead          = 1;
    tb_max_cycles = 2_400_000;
  endfunction

  virtual function void check();
    expect_all(StatusOk);
    tb_figure({"ring_occupancy_bound_", name}, $sformatf("%0d (carrier %0d)",
              env.measure.occupancy_max, env.measure.occupancy_carrier));
    if (env.measure.latency_count == 0) tb_error("worst_mix", "no trailer latency measured");
    if (!tb_ring_monitor)
      tb_error("worst_mix", "no ring monitor in the build, occupancy not measured");
    else if (tb_ring_occupancy_max > RingOccupancyBound)
      tb_error("worst_mix", $sformatf("ring of carrier %0d held %0d beats, more than %0d",
                                      tb_ring_occupancy_carrier, tb_ring_occupancy_max,
                                      RingOccupancyBound));
  endfunction

endclass
