// =============================================================================
// tb_oc_demod_ref_dsp.sv : reference signal processing self-test
// =============================================================================

module tb_oc_demod_ref_dsp;

  `include "oc_demod_ref_dsp.svh"

  int failures;
  int checks;

  function automatic void check(string what, longint got, longint expected);
    checks++;
    if (got != expected) begin
      failures++;
      $display("ERROR %s: got %0d, expected %0d", what, got, expected);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  task automatic check_cordic(longint x, longint y, int angle, int magnitude, int shift);
    int          got_angle;
    int unsigned got_magnitude, got_shift;
    oc_demod_ref_dsp::cordic(x, y, 1, got_angle, got_magnitude, got_shift);
    check($sformatf("cordic(%0d,%0d) angle", x, y), got_angle, angle);
    check($sformatf("cordic(%0d,%0d) magnitude", x, y), got_magnitude, magnitude);
    check($sformatf("cordic(%0d,%0d) shift", x, y), got_shift, shift);
  endtask

  // ---------------------------------------------------------------------------
  // Clean burst through search and pipeline
  // ---------------------------------------------------------------------------
  // QPSK of amplitude 256 per component at nominal timing, W = 2, with data
  // symbol d carrying bits d[1:0]. A real positive input gives angle 1, not 0,
  // so the frequency estimate is 1 and the NCO turns one table step late in
  // the burst.
  task automatic check_clean_burst();
    localparam int W = 2;
    bit     [127:0] uw = 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D;
    bit     [ 15:0] pilot = 16'h4B1E;
    bit     [ 26:0] qpsk = '0;
    int             x_i[], x_q[], r_i[], r_q[];
    int             z_i[784], z_q[784];
    int             samples, u_i, u_q, k_data, symbols, esn0, wrong;
    bit             detected;
    int             metric, timing, freq, phase64, t0, gain, gain_shift, best;
    longint         m_best, e_best;
    bit     [ 31:0] llrs;

    samples = 2 * (961 + 2 * W);
    x_i     = new[samples];
    x_q     = new[samples];
    for (int j = 0; j < samples; j++) begin
      x_i[j] = 0;
      x_q[j] = 0;
    end
    for (int k = 0; k < 960; k++) begin
      int position = 2 * (W + k);
      if (k < 64) oc_demod_ref_dsp::uw_symbol(uw, k, u_i, u_q);
      else if ((k - 64) % 64 < 8) oc_demod_ref_dsp::pilot_symbol(pilot, (k - 64) % 64, u_i, u_q);
      else begin
        k_data = 56 * ((k - 64) / 64) + (k - 64) % 64 - 8;
        u_i    = k_data[1] ? -1 : 1;
        u_q    = k_data[0] ? -1 : 1;
      end
      x_i[position] = 256 * u_i;
      x_q[position] = 256 * u_q;
    end

    r_i = new[4 * W + 127];
    r_q = new[4 * W + 127];
    for (int n = 0; n < 4 * W + 127; n++) begin
      r_i[n] = x_i[n];
      r_q[n] = x_q[n];
    end
    oc_demod_ref_dsp::uw_search(r_i, r_q, W, uw, 144, detected, metric, timing, freq, phase64,
                                t0, gain, gain_shift, best, m_best, e_best);
    check("clean detected", detected, 1);
    check("clean best", best, 2 * W);
    check("clean timing", timing, 0);
    check("clean t0", t0, 512);
    check("clean freq", freq, 1);
    check("clean M", m_best, 4 * (16 * 2 * 256) * (16 * 2 * 256));
    check("clean E", e_best, 64 * 2 * 65536);

    oc_demod_ref_dsp::track_burst(x_i, x_q, W, t0, gain, gain_shift, phase64, freq, pilot, 1, 6,
                                  samples, z_i, z_q, symbols, esn0);
    check("clean symbols", symbols, 784);
    check("clean esn0 above 40 dB", esn0 > 640, 1);
    wrong = 0;
    for (int d = 0; d < 784; d++) begin
      llrs = oc_demod_ref_dsp::demap(z_i[d], z_q[d], qpsk);
      if ($signed(llrs[7:0]) >= 0 == d[1] || $signed(llrs[15:8]) >= 0 == d[0] ||
          llrs[31:16] != 0)
        wrong++;
    end
    check("clean LLR signs wrong", wrong, 0);

    // The window cut after beat 500 keeps the data symbols of blocks 0 to 5
    oc_demod_ref_dsp::track_burst(x_i, x_q, W, t0, gain, gain_shift, phase64, freq, pilot, 1, 6,
                                  2 * (500 - (16 - W)), z_i, z_q, symbols, esn0);
    check("cut symbols", symbols, oc_demod_ref_dsp::symbols_in(W, t0, 500 - (16 - W)));
    check("cut esn0", esn0, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Timing fraction at an edge of the search
  // ---------------------------------------------------------------------------
  // The UW of amplitude peak per component on the edge candidate and of
  // amplitude inner one sample inward, so M_in / M(p^) is (inner / peak)^2.
  task automatic check_edge(string name, int w, bit at_end, int peak, int inner, int best_expected,
                            int timing_expected);
    bit     [127:0] uw = 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D;
    int             r_i[], r_q[];
    int             start, step, u_i, u_q;
    bit             detected;
    int             metric, timing, freq, phase64, t0, gain, gain_shift, best;
    longint         m_best, e_best;

    r_i  = new[4 * w + 127];
    r_q  = new[4 * w + 127];
    start = at_end ? 4 * w : 0;
    step  = at_end ? -1 : 1;
    foreach (r_i[n]) begin
      r_i[n] = 0;
      r_q[n] = 0;
    end
    for (int k = 0; k < 64; k++) begin
      oc_demod_ref_dsp::uw_symbol(uw, k, u_i, u_q);
      r_i[start+2*k] = peak * u_i;
      r_q[start+2*k] = peak * u_q;
      if (w > 0) begin
        r_i[start+step+2*k] = inner * u_i;
        r_q[start+step+2*k] = inner * u_q;
      end
    end
    oc_demod_ref_dsp::uw_search(r_i, r_q, w, uw, 144, detected, metric, timing, freq, phase64, t0,
                                gain, gain_shift, best, m_best, e_best);
    check({name, " best"}, best, best_expected);
    check({name, " timing"}, timing, timing_expected);
    check({name, " t0"}, t0, 512 + timing_expected);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  initial begin
    int     gain, gain_shift;
    real    fraction;
    real    h      [4];
    longint rounded;
    bit [26:0] apsk;

    // Small inputs show the y >= 0 branch at y = 0
    check_cordic(1, 0, -1797, 14, 0);
    check_cordic(0, 1, 18181, 1, 0);
    check_cordic(-1, 0, 30971, 14, 0);
    check_cordic(0, -1, -18181, 14, 0);
    check_cordic(16384, 0, 1, 26983, 0);
    check_cordic(0, 16384, 16383, 26982, 0);
    check_cordic(1000, 1000, 8189, 2333, 0);
    check_cordic(1 << 20, -(1 << 20), -8193, 38157, 6);
    check_cordic(-32768, 0, -32767, 26983, 1);

    // D(x): L = 0 to 6 and the top index
    check("D(1)", oc_demod_ref_dsp::log2db(1), 1);
    check("D(2)", oc_demod_ref_dsp::log2db(2), 49);
    check("D(64)", oc_demod_ref_dsp::log2db(64), 290);
    check("D(127)", oc_demod_ref_dsp::log2db(127), 337);

    // Gain table and shift
    oc_demod_ref_dsp::gain_of(128, 0, gain, gain_shift);
    check("G[0]", gain, 38156);
    check("shift at 128", gain_shift, 8);
    oc_demod_ref_dsp::gain_of(255, 0, gain, gain_shift);
    check("G[127]", gain, 19153);
    oc_demod_ref_dsp::gain_of(0, 0, gain, gain_shift);
    check("G at 0", gain, 38156);
    check("shift at 0", gain_shift, 8);
    oc_demod_ref_dsp::gain_of(1, 2, gain, gain_shift);
    check("G at 1", gain, 38156);
    check("shift at 1 >> 2", gain_shift, 3);

    // Taps against cubic Lagrange
    for (int f = 0; f < 16; f++) begin
      fraction = f / 16.0;
      h[0] = -fraction * (fraction - 1) * (fraction - 2) / 6.0;
      h[1] = (fraction + 1) * (fraction - 1) * (fraction - 2) / 2.0;
      h[2] = -(fraction + 1) * fraction * (fraction - 2) / 2.0;
      h[3] = (fraction + 1) * fraction * (fraction - 1) / 6.0;
      for (int t = 0; t < 4; t++) begin
        rounded = oc_demod_ref_dsp::round_away(256.0 * h[t]);
        check($sformatf("tap h%0d at f=%0d", t, f), oc_demod_ref_dsp::taps[f][t], rounded);
      end
    end
    check("interpolate f=0", oc_demod_ref_dsp::interpolate(0, 7, -300, 9, 11), -300);

    // NCO table
    check("cos[0]", oc_demod_ref_dsp::cos_table[0], 2047);
    check("sin[0]", oc_demod_ref_dsp::sin_table[0], 0);
    check("cos[128]", oc_demod_ref_dsp::cos_table[128], 1447);
    check("sin[256]", oc_demod_ref_dsp::sin_table[256], 2047);
    check("cos[256]", oc_demod_ref_dsp::cos_table[256], 0);
    check("cos[512]", oc_demod_ref_dsp::cos_table[512], -2047);
    check("sin[768]", oc_demod_ref_dsp::sin_table[768], -2047);

    // QPSK LLRs, 1448 z per bit before the shift
    check("qpsk saturated", oc_demod_ref_dsp::demap(100, -50, 27'd0), 32'h0000_817F);
    check("qpsk >>> 10", oc_demod_ref_dsp::demap(100, -50, 27'(10 << 2)), 32'h0000_B97F);
    check("qpsk >>> 4", oc_demod_ref_dsp::demap(1, -1, 27'(4 << 2)), 32'h0000_A55A);
    check("qpsk zero", oc_demod_ref_dsp::demap(0, 0, 27'(3)), 32'h0);

    // 8PSK on point 000 and 16APSK on point 0110 give the label's signs
    apsk = {10'd579, 10'd203, 5'd12, 2'd2};
    begin
      bit [31:0] llrs;
      llrs = oc_demod_ref_dsp::demap(362, 362, 27'd1 | 27'(20 << 2));
      check("8psk 000 signs", {llrs[23], llrs[15], llrs[7], llrs[31:24] != 0}, 0);
      llrs = oc_demod_ref_dsp::demap(-559, 150, apsk);
      check("16apsk 0110 signs", {llrs[31], llrs[23], llrs[15], llrs[7]}, 4'b0110);
    end

    check_clean_burst();

    // Edge fractions: f = 20 gives EDGE 4, f = 0 gives -8, toward the inner side
    check_edge("edge p=0 f=20", 1, 0, 256, 202, 0, -32 + 4);
    check_edge("edge p=4W f=20", 1, 1, 256, 202, 4, 32 - 4);
    check_edge("edge p=0 f=0", 2, 0, 256, 0, 0, -64 - 8);
    check_edge("edge p=4W f=0", 2, 1, 256, 0, 8, 64 + 8);
    check_edge("edge p=0 f=32", 1, 0, 256, 256, 0, -32 + 8);
    check_edge("edge W=0", 0, 0, 256, 202, 0, 0);
    check_edge("edge M=0", 1, 0, 0, 0, 0, -32);

    if (failures == 0) $display("PASS tb_oc_demod_ref_dsp %0d checks", checks);
    else $error("FAIL tb_oc_demod_ref_dsp %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule
