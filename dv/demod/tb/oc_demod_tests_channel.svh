// =============================================================================
// oc_demod_tests_channel.svh : channel model checks and algorithm figures
// =============================================================================

class oc_demod_test_channel extends oc_demod_test;

  // Bursts per Es/N0 point of the algorithm figures
  int unsigned bursts = 100;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    void'($value$plusargs("BURSTS=%d", bursts));
  endfunction

  // Beats of one slot of a burst's carrier, as the sample source sends them
  function void slot_samples(oc_demod_burst_truth burst, output int x_i[], output int x_q[]);
    x_i = new[2048];
    x_q = new[2048];
    for (int unsigned offset = 0; offset < 1024; offset++) begin
      logic [BeatW-1:0] data;
      data = env.channel.beat(burst.carrier, burst.sf, (burst.slot << 10) + offset);
      for (int p = 0; p < 2; p++) begin
        x_i[2*offset+p] = sext(32'(data[24*p+:12]), 12);
        x_q[2*offset+p] = sext(32'(data[24*p+12+:12]), 12);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Signal to noise at the true symbol instants
  // ---------------------------------------------------------------------------
  task check_snr(real esn0_db);
    oc_demod_burst_truth burst;
    int                  x_i[];
    int                  x_q[];
    real                 error_power;
    real                 measured;
    real                 noise_power;

    burst         = env.channel.draw_burst(0, 24'h000010, 0, 0, 8, esn0_db);
    burst.timing  = 0.0;
    burst.freq    = 0.0;
    burst.phase   = 0.0;
    burst.modcod  = 0;
    env.channel.add_burst(burst);
    slot_samples(burst, x_i, x_q);
    error_power = 0.0;
    for (int k = 0; k < BurstSymbols; k++) begin
      real e_i;
      real e_q;
      e_i = x_i[2*(16+k)] - burst.amplitude * burst.symbol_i[k];
      e_q = x_q[2*(16+k)] - burst.amplitude * burst.symbol_q[k];
      error_power += e_i * e_i + e_q * e_q;
    end
    measured = ratio_to_db(burst.amplitude ** 2 / (error_power / BurstSymbols));

    // Odd samples of an empty slot hold noise alone
    burst         = env.channel.draw_burst(0, 24'h000011, 0, 0, 8, esn0_db);
    burst.present = 1'b0;
    env.channel.add_burst(burst);
    slot_samples(burst, x_i, x_q);
    noise_power = 0.0;
    for (int n = 0; n < 2048; n++) noise_power += x_i[n] * x_i[n] + x_q[n] * x_q[n];
    noise_power /= 2048;

    $display("channel: Es/N0 %0.1f dB measured %0.2f dB, noise rms %0.1f of %0.1f", esn0_db,
             measured, $sqrt(noise_power), env.channel.noise_rms[0]);
    if (measured < esn0_db - 0.5 || measured > esn0_db + 0.5)
      tb_error("channel", $sformatf("Es/N0 %0.2f dB at the symbol instants, set %0.1f dB", measured,
                                    esn0_db));
    if ($sqrt(noise_power) < 0.9 * env.channel.noise_rms[0] ||
        $sqrt(noise_power) > 1.1 * env.channel.noise_rms[0])
      tb_error("channel", $sformatf("noise rms %0.1f, set %0.1f", $sqrt(noise_power),
                                    env.channel.noise_rms[0]));
  endtask

  // ---------------------------------------------------------------------------
  // Algorithm alone on channel bursts
  // ---------------------------------------------------------------------------
  // The specification's fixed-point steps, as the model computes them, on
  // bursts of the channel at one Es/N0. The figures bound what the block can
  // reach and are named model_ to keep them apart from the block's own.
  task algorithm(real esn0_db, int unsigned modcod, bit noise_only = 1'b0);
    int unsigned window;
    int unsigned found;
    real         timing_sq;
    real         freq_sq;
    real         esn0_sum;
    real         errors;
    longint      bits;
    string       label;

    window    = env.plan.window;
    found     = 0;
    timing_sq = 0.0;
    freq_sq   = 0.0;
    esn0_sum  = 0.0;
    errors    = 0.0;
    bits      = 0;
    for (int unsigned n = 0; n < bursts; n++) begin
      oc_demod_burst_truth burst;
      int                  x_i[];
      int                  x_q[];
      int                  r_i[];
      int                  r_q[];
      int                  w_i[];
      int                  w_q[];
      bit                  detected;
      int                  metric, timing, freq, phase64, t0, gain, gain_shift, best;
      longint              metric_best, energy_best;
      int                  z_i[DataSymbols];
      int                  z_q[DataSymbols];
      int                  done, esn0;

      burst         = env.channel.draw_burst(1, 24'h000100 + n, 0, 0, window, esn0_db);
      burst.modcod  = modcod;
      burst.present = !noise_only;
      env.channel.add_burst(burst);
      slot_samples(burst, x_i, x_q);

      r_i = new[4 * window + 127];
      r_q = new[4 * window + 127];
      foreach (r_i[i]) begin
        r_i[i] = x_i[2*(16-window)+i];
        r_q[i] = x_q[2*(16-window)+i];
      end
      oc_demod_ref_dsp::uw_search(r_i, r_q, window, env.channel.uw, 144, detected, metric, timing,
                                  freq, phase64, t0, gain, gain_shift, best, metric_best,
                                  energy_best);
      if (!detected) continue;
      found++;
      if (noise_only) continue;
      timing_sq += (real'(timing) / 32.0 - burst.timing) ** 2;
      freq_sq += (real'(freq) / 1048576.0 - burst.freq) ** 2;

      w_i = new[2 * (961 + 2 * window)];
      w_q = new[2 * (961 + 2 * window)];
      foreach (w_i[i]) begin
        w_i[i] = x_i[2*(16-window)+i];
        w_q[i] = x_q[2*(16-window)+i];
      end
      oc_demod_ref_dsp::track_burst(w_i, w_q, window, t0, gain, gain_shift, phase64, freq,
                                    env.channel.pilot, 1, 8, w_i.size(), z_i, z_q, done, esn0);
      esn0_sum += real'(esn0) / 16.0 - esn0_db;
      for (int d = 0; d < done; d++) begin
        logic [31:0] llrs;
        llrs = oc_demod_ref_dsp::demap(z_i[d], z_q[d], env.channel.modcods[modcod]);
        for (int b = 0; b < int'(oc_demod_channel::label_bits(burst.modulation)); b++) begin
          int value;
          value = sext(32'(llrs[8*b+:8]), 8);
          bits++;
          if (value == 0) errors += 0.5;
          else if ((value < 0) != burst.labels[d][b]) errors += 1.0;
        end
      end
    end

    label = $sformatf("%s_%0.1fdB", oc_demod_measure::modulation_name(
                      env.channel.modcods[modcod][1:0]), esn0_db);
    if (noise_only) begin
      tb_figure("model_false_detect_noise", $sformatf("%0d/%0d", found, bursts));
      return;
    end
    tb_figure({"model_detect_", label}, $sformatf("%0d/%0d", found, bursts));
    if (found == 0) return;
    tb_figure({"model_timing_rms_", label}, $sformatf("%0.4f", $sqrt(timing_sq / found)));
    tb_figure({"model_freq_rms_", label}, $sformatf("%0.6f", $sqrt(freq_sq / found)));
    tb_figure({"model_esn0_mean_error_", label}, $sformatf("%0.2f", esn0_sum / found));
    tb_figure({"model_ber_", label}, $sformatf("%0.5f", bits == 0 ? 0.0 : errors / bits));
  endtask

  virtual task body();
    env.channel.modcods[0] = modcod_word(0, 4);
    env.channel.modcods[1] = modcod_word(1, 4);
    env.channel.modcods[2] = modcod_word(2, 4, 203, 579);
    env.channel.set_level(0, 40.0);
    check_snr(40.0);
    env.channel.set_level(0, 10.0);
    check_snr(10.0);
    env.channel.set_level(0, 0.0);
    check_snr(0.0);

    env.channel.set_level(1, 0.0);
    algorithm(0.0, 0);
    algorithm(0.0, 0, 1'b1);
    env.channel.set_level(1, 6.0);
    algorithm(6.0, 0);
    env.channel.set_level(1, 15.0);
    algorithm(15.0, 0);
    algorithm(15.0, 2);
  endtask

endclass
