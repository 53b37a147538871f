// =============================================================================
// tb_oc_demod_ref_dsp_vectors.sv : reference DSP vectors for the Python check
// =============================================================================

// Writes random bursts with the model's estimates, symbols and LLRs to
// ref_dsp_vectors.txt, which ref_dsp_check.py recomputes on its own.
module tb_oc_demod_ref_dsp_vectors;

  `include "oc_demod_ref_dsp.svh"

  localparam int   Bursts = 60;
  localparam real  Pi     = 3.141592653589793;

  initial begin
    int         fd, w, samples, stored, kp, ki, threshold, symbols, esn0, k;
    int         x_i[], x_q[], z_i[784], z_q[784];
    bit         detected;
    int         metric, timing, freq, phase64, t0, gain, gain_shift, best;
    longint     metric_best, energy_best;
    bit [127:0] uw;
    bit [ 15:0] pilot;
    bit [ 26:0] entry;
    real        phase, step, amplitude, offset, s_i, s_q, a, b, noise;

    fd = $fopen("ref_dsp_vectors.txt", "w");
    for (int t = 0; t < Bursts; t++) begin
      w         = $urandom_range(0, 8);
      uw        = {$urandom, $urandom, $urandom, $urandom};
      pilot     = $urandom;
      kp        = $urandom_range(0, 4);
      ki        = $urandom_range(3, 9);
      threshold = $urandom_range(0, 200);
      samples   = 2 * (961 + 2 * w);
      x_i       = new[samples];
      x_q       = new[samples];
      phase     = $urandom_range(0, 999) / 1000.0 * 2 * Pi;
      step      = (int'($urandom_range(0, 2000)) - 1000) / 1000.0 * 0.01 * 2 * Pi;
      amplitude = 50 + $urandom_range(0, 900);
      offset    = $urandom_range(0, 4 * w * 8) / 8.0;
      noise     = amplitude / 300.0;

      // Held symbols with uniform noise, every tenth burst clipped
      for (int j = 0; j < samples; j++) begin
        k = int'($floor((j - offset) / 2.0 + 0.5));
        if (k >= 0 && k < 64) begin
          s_i = uw[2*k] ? -1 : 1;
          s_q = uw[2*k+1] ? -1 : 1;
        end else if (k >= 64 && k < 960 && (k - 64) % 64 < 8) begin
          s_i = pilot[2*((k-64)%64)] ? -1 : 1;
          s_q = pilot[2*((k-64)%64)+1] ? -1 : 1;
        end else begin
          s_i = $urandom_range(0, 1) ? -1 : 1;
          s_q = $urandom_range(0, 1) ? -1 : 1;
        end
        a = amplitude * (s_i * $cos(phase + step * k) - s_q * $sin(phase + step * k)) +
            (int'($urandom_range(0, 200)) - 100) * noise;
        b = amplitude * (s_i * $sin(phase + step * k) + s_q * $cos(phase + step * k)) +
            (int'($urandom_range(0, 200)) - 100) * noise;
        if (t % 10 == 9) begin
          a = a * 2.5;
          b = b * 2.5;
        end
        x_i[j] = int'(oc_demod_ref_dsp::sat(longint'(a), 12));
        x_q[j] = int'(oc_demod_ref_dsp::sat(longint'(b), 12));
      end

      // Every third window cut short
      oc_demod_ref_dsp::uw_search(x_i, x_q, w, uw, threshold, detected, metric, timing, freq,
                                  phase64, t0, gain, gain_shift, best, metric_best, energy_best);
      stored = (t % 3 == 2) ? $urandom_range(200, samples) : samples;
      oc_demod_ref_dsp::track_burst(x_i, x_q, w, t0, gain, gain_shift, phase64, freq, pilot, kp,
                                    ki, stored, z_i, z_q, symbols, esn0);
      entry = {10'($urandom_range(500, 600)), 10'($urandom_range(150, 250)),
               5'($urandom_range(0, 12)), 2'($urandom_range(0, 3))};

      $fwrite(fd, "T %0d %h %h %0d %0d %0d %0d %0d %h\n", w, uw, pilot, kp, ki, threshold, stored,
              samples, entry);
      for (int j = 0; j < samples; j++) $fwrite(fd, "%0d %0d ", x_i[j], x_q[j]);
      $fwrite(fd, "\nE %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", detected, metric, timing,
              freq, phase64, t0, gain, gain_shift, best, metric_best, energy_best);
      $fwrite(fd, "Z %0d %0d", symbols, esn0);
      for (int d = 0; d < symbols; d++)
        $fwrite(fd, " %0d %0d %0d", z_i[d], z_q[d], oc_demod_ref_dsp::demap(z_i[d], z_q[d], entry));
      $fwrite(fd, "\n");
    end
    $fclose(fd);
    $display("PASS tb_oc_demod_ref_dsp_vectors %0d bursts written", Bursts);
    $finish;
  end

endmodule
