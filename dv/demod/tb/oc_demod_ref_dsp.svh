// =============================================================================
// oc_demod_ref_dsp.svh : bit-exact demodulator signal processing
// =============================================================================

// Every value is held in longint so that >>> is always arithmetic. An unsigned
// operand anywhere in an expression would turn the shifts logical.
class oc_demod_ref_dsp;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int RegionCandidates = 33;
  localparam int DataCount        = 784;
  localparam int PhaseMask        = (1 << 20) - 1;

  static bit     tables_ready;
  static int     atan_table [14];
  static int     log_table  [64];
  static int     gain_table [128];
  static int     cos_table  [1024];
  static int     sin_table  [1024];
  static int     taps       [16][4];
  static int     mu_table   [33];
  static int     edge_table [33];
  static int     pulse_table[9];
  static real    cordic_gain;

  // Symbols clipped by the normalization and by the derotation, high and low
  static longint unsigned clipped[2][2];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Half away from zero, as C's round()
  static function longint round_away(real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  static function int bitlen(bit [63:0] value);
    int length = 0;
    while (value != 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  static function longint sat(longint value, int bits);
    longint top    = (longint'(1) <<< (bits - 1)) - 1;
    longint bottom = -(longint'(1) <<< (bits - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  static function longint magnitude_of(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  static function void init();
    real pi;
    if (tables_ready) return;
    pi = 3.14159265358979323846;

    atan_table = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

    cordic_gain = 1.0;
    for (int i = 0; i < 14; i++) cordic_gain = cordic_gain * $sqrt(1.0 + $pow(2.0, -2.0 * i));

    for (int i = 0; i < 64; i++)
      log_table[i] = int'(round_away(160.0 * $log10(1.0 + (i + 0.5) / 64.0)));

    for (int g = 128; g < 256; g++)
      gain_table[g-128] = int'(round_away(512.0 * 16.0 * $sqrt(2.0) * cordic_gain * 256.0 / g));

    for (int i = 0; i < 1024; i++) begin
      cos_table[i] = int'(round_away(2047.0 * $cos(2.0 * pi * i / 1024.0)));
      sin_table[i] = int'(round_away(2047.0 * $sin(2.0 * pi * i / 1024.0)));
    end

    taps = '{
        '{0, 256, 0, 0},       '{-5, 247, 16, -3},    '{-9, 236, 34, -5},
        '{-12, 224, 52, -8},   '{-14, 210, 70, -10},  '{-15, 195, 89, -12},
        '{-16, 179, 107, -14}, '{-16, 162, 126, -15}, '{-16, 144, 144, -16},
        '{-15, 126, 162, -16}, '{-14, 107, 179, -16}, '{-12, 89, 195, -15},
        '{-10, 70, 210, -14},  '{-8, 52, 224, -12},   '{-5, 34, 236, -9},
        '{-3, 16, 247, -5}
    };

    mu_table = '{0, 0, 1, 1, 1, 2, 2, 3, 3, 3, 3, 4, 4, 4, 5, 5, 5, 5, 6, 6, 6, 6, 6, 7, 7, 7, 7,
                 7, 7, 8, 8, 8, 8};
    edge_table = '{-8, -8, -8, -8, -7, -6, -5, -4, -3, -3, -2, -1, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5,
                   5, 5, 6, 6, 6, 7, 7, 7, 8, 8};
    pulse_table = '{1024, 1022, 1017, 1009, 997, 982, 965, 944, 920};

    tables_ready = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // CORDIC vectoring
  // ---------------------------------------------------------------------------
  static function void cordic(input longint x_in, input longint y_in, input bit normalize,
                              output int angle, output int unsigned magnitude,
                              output int unsigned shift);
    longint x, y, z, x_next, largest;
    int     h;
    init();
    x = x_in;
    y = y_in;
    h = 0;

    if (normalize) begin
      largest = magnitude_of(x) > magnitude_of(y) ? magnitude_of(x) : magnitude_of(y);
      h = bitlen(largest) - 15;
      if (h < 0) h = 0;
      x = x >>> h;
      y = y >>> h;
    end

    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 32768;
    end

    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y      = y - (x >>> i);
        z      = z + atan_table[i];
      end else begin
        x_next = x - (y >>> i);
        y      = y + (x >>> i);
        z      = z - atan_table[i];
      end
      x = x_next;
    end

    z         = z & 64'hFFFF;
    angle     = (z >= 32768) ? int'(z - 65536) : int'(z);
    magnitude = int'(x);
    shift     = h;
  endfunction

  // ---------------------------------------------------------------------------
  // Log in 1/16 dB
  // ---------------------------------------------------------------------------
  static function int log2db(input bit [63:0] x);
    int     leading;
    longint index;
    init();
    if (x == 0) return 0;
    leading = bitlen(x) - 1;
    if (leading >= 6) index = longint'((x >> (leading - 6)) & 64'd63);
    else index = longint'((x << (6 - leading)) & 64'd63);
    return ((3083 * leading) >> 6) + log_table[index];
  endfunction

  // ---------------------------------------------------------------------------
  // Gain mantissa and shift
  // ---------------------------------------------------------------------------
  static function void gain_of(input longint magnitude, input int unsigned magnitude_shift,
                               output int gain, output int gain_shift);
    int     leading;
    longint mantissa;
    int     exponent;
    init();
    if (magnitude == 0) begin
      mantissa = 128;
      exponent = 0;
    end else begin
      leading  = bitlen(magnitude) - 1;
      mantissa = (leading >= 7) ? (magnitude >> (leading - 7)) : (magnitude << (7 - leading));
      exponent = leading - 7 + int'(magnitude_shift);
    end
    gain       = gain_table[mantissa-128];
    gain_shift = 8 + exponent;
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol points
  // ---------------------------------------------------------------------------
  static function void uw_symbol(input bit [127:0] uw, input int k, output int u_i,
                                 output int u_q);
    u_i = uw[2*k] ? -1 : 1;
    u_q = uw[2*k+1] ? -1 : 1;
  endfunction

  static function void pilot_symbol(input bit [15:0] pilot, input int j, output int p_i,
                                    output int p_q);
    p_i = pilot[2*j] ? -1 : 1;
    p_q = pilot[2*j+1] ? -1 : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // UW search and estimates
  // ---------------------------------------------------------------------------
  // r_i and r_q hold the region from sample 2 (16 - W), 4W + 127 samples.
  static function void uw_search(
      input int r_i[], input int r_q[], input int w, input bit [127:0] uw, input int threshold,
      output bit detected, output int metric, output int timing, output int freq,
      output int phase64, output int t0, output int gain, output int gain_shift,
      output int best, output longint metric_best, output longint energy_best);
    longint m       [RegionCandidates];
    longint e       [RegionCandidates];
    longint c_i     [4];
    longint c_q     [4];
    longint x, y, n, q, mu, fine;
    int     u_i, u_q, candidates;
    int     angle, a3;
    int unsigned mag, shift, m3, h3;
    init();
    candidates = 4 * w + 1;

    // Metric and energy of every candidate
    for (int p = 0; p < candidates; p++) begin
      m[p] = 0;
      e[p] = 0;
      for (int s = 0; s < 4; s++) begin
        longint acc_i = 0;
        longint acc_q = 0;
        for (int k = 16 * s; k < 16 * s + 16; k++) begin
          longint ri = r_i[p+2*k];
          longint rq = r_q[p+2*k];
          uw_symbol(uw, k, u_i, u_q);
          acc_i += ri * u_i + rq * u_q;
          acc_q += rq * u_i - ri * u_q;
          e[p] += ri * ri + rq * rq;
        end
        m[p] += acc_i * acc_i + acc_q * acc_q;
      end
    end

    // Best candidate, earliest on a tie
    best = 0;
    for (int p = 1; p < candidates; p++) if (m[p] > m[best]) best = p;
    metric_best = m[best];
    energy_best = e[best];
    detected    = (16 * m[best] >= longint'(threshold) * e[best]);
    if (m[best] == 0) metric = -2048;
    else
      metric = int'(sat(longint'(log2db(64'(m[best]))) - longint'(log2db(64'(16 * e[best]))), 12));

    // Timing fraction
    mu = 0;
    if (best > 0 && best < candidates - 1) begin
      n  = m[best+1] - m[best-1];
      q  = 2 * m[best] - m[best-1] - m[best+1];
      fine = (64 * magnitude_of(n) + q) / (2 * q);
      if (fine > 32) fine = 32;
      mu = mu_table[fine];
      if (n < 0) mu = -mu;
    end else if (w > 0 && m[best] > 0) begin
      // Edge candidate, counted toward its one inner neighbour
      n    = (best == 0) ? m[1] : m[best-1];
      fine = (64 * n + m[best]) / (2 * m[best]);
      if (fine > 32) fine = 32;
      mu = edge_table[fine];
      if (best != 0) mu = -mu;
    end
    timing = 16 * (best - 2 * w) + int'(mu);
    t0     = 16 * (32 - 2 * w + best) + int'(mu);

    // Segment sums at the best candidate
    for (int s = 0; s < 4; s++) begin
      c_i[s] = 0;
      c_q[s] = 0;
      for (int k = 16 * s; k < 16 * s + 16; k++) begin
        longint ri = r_i[best+2*k];
        longint rq = r_q[best+2*k];
        uw_symbol(uw, k, u_i, u_q);
        c_i[s] += ri * u_i + rq * u_q;
        c_q[s] += rq * u_i - ri * u_q;
      end
    end

    // Frequency
    x = 0;
    y = 0;
    for (int s = 1; s < 4; s++) begin
      x += c_i[s] * c_i[s-1] + c_q[s] * c_q[s-1];
      y += c_q[s] * c_i[s-1] - c_i[s] * c_q[s-1];
    end
    cordic(x, y, 1, angle, mag, shift);
    freq = angle;

    // Phase and amplitude
    cordic(c_i[3], c_q[3], 1, a3, m3, h3);
    phase64 = int'((16 * longint'(a3) + ((17 * longint'(freq)) >>> 1)) & PhaseMask);
    gain_of(longint'(m3), h3, gain, gain_shift);
    gain = int'((longint'(gain) * pulse_table[(mu < 0) ? -mu : mu] + 512) >> 10);
  endfunction

  // ---------------------------------------------------------------------------
  // Interpolation, normalization and derotation
  // ---------------------------------------------------------------------------
  static function longint interpolate(int fraction, longint x0, longint x1, longint x2,
                                      longint x3);
    return (taps[fraction][0] * x0 + taps[fraction][1] * x1 + taps[fraction][2] * x2 +
            taps[fraction][3] * x3 + 128) >>> 8;
  endfunction

  static function longint normalize(longint v, int gain, int gain_shift);
    longint value;
    value = (v * gain + (longint'(1) <<< (gain_shift - 1))) >>> gain_shift;
    count_clip(0, value);
    return sat(value, 12);
  endfunction

  static function void count_clip(int step, longint value);
    if (value > 2047) clipped[step][0]++;
    if (value < -2048) clipped[step][1]++;
  endfunction

  static function void derotate(input longint y_i, input longint y_q, input longint phase,
                                output longint z_i, output longint z_q);
    int     index;
    longint c, t;
    index = int'(((phase + 512) >> 10) & 1023);
    c     = cos_table[index];
    t     = sin_table[index];
    z_i   = (y_i * c + y_q * t + 1024) >>> 11;
    z_q   = (y_q * c - y_i * t + 1024) >>> 11;
    count_clip(1, z_i);
    count_clip(1, z_q);
    z_i = sat(z_i, 12);
    z_q = sat(z_q, 12);
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol pipeline of one burst
  // ---------------------------------------------------------------------------
  // x_i and x_q hold the window from its first sample, position 32 - 2W.
  // Symbols stop at the first one whose taps lie past samples_stored, and
  // Es/N0 is 0 unless every pilot was reached.
  static function void track_burst(
      input int x_i[], input int x_q[], input int w, input int t0, input int gain,
      input int gain_shift, input int phase64, input int freq, input bit [15:0] pilot,
      input int kp, input int ki, input int samples_stored, output int z_i[DataCount],
      output int z_q[DataCount], output int symbols_done, output int esn0);
    longint phase, frequency, first, y_i, y_q, zi, zq;
    longint acc_i, acc_q, block_sum, power_sum, signal, noise;
    int     fraction, position, index, data, p_i, p_q, angle, pilots;
    int unsigned mag, shift;
    init();

    phase        = phase64;
    frequency    = freq;
    fraction     = t0 & 15;
    first        = 32 - 2 * w;
    data         = 0;
    pilots       = 0;
    acc_i        = 0;
    acc_q        = 0;
    block_sum    = 0;
    power_sum    = 0;
    symbols_done = 0;
    esn0         = 0;
    for (int d = 0; d < DataCount; d++) begin
      z_i[d] = 0;
      z_q[d] = 0;
    end

    for (int k = 64; k < 960; k++) begin
      int slot_symbol;
      position = (t0 >> 4) + 2 * k;
      index    = position - int'(first);
      if (index + 2 >= samples_stored) break;

      // Interpolate, normalize, derotate
      y_i = normalize(interpolate(fraction, x_i[index-1], x_i[index], x_i[index+1], x_i[index+2]),
                      gain, gain_shift);
      y_q = normalize(interpolate(fraction, x_q[index-1], x_q[index], x_q[index+1], x_q[index+2]),
                      gain, gain_shift);
      derotate(y_i, y_q, phase, zi, zq);

      slot_symbol = (k - 64) % 64;
      if (slot_symbol < 8) begin
        pilot_symbol(pilot, slot_symbol, p_i, p_q);
        acc_i += zi * p_i + zq * p_q;
        acc_q += zq * p_i - zi * p_q;
        power_sum += zi * zi + zq * zq;
        pilots++;
      end else begin
        z_i[data] = int'(zi);
        z_q[data] = int'(zq);
        data++;
      end

      // Phase step and pilot loop
      if (slot_symbol == 7) begin
        acc_i = sat(acc_i, 16);
        acc_q = sat(acc_q, 16);
        block_sum += acc_i * acc_i + acc_q * acc_q;
        cordic(acc_i, acc_q, 0, angle, mag, shift);
        phase     = (phase + frequency + ((16 * longint'(angle)) >>> kp)) & PhaseMask;
        frequency = sat(frequency + ((16 * longint'(angle)) >>> ki), 18);
        acc_i     = 0;
        acc_q     = 0;
      end else begin
        phase = (phase + frequency) & PhaseMask;
      end
    end
    symbols_done = data;

    // Es/N0 over the 112 pilots
    if (pilots == 112) begin
      signal = block_sum - 2 * power_sum;
      noise  = 16 * power_sum - block_sum;
      if (signal <= 0) esn0 = -2048;
      else if (noise <= 0) esn0 = 2047;
      else esn0 = int'(sat(longint'(log2db(64'(signal))) - longint'(log2db(64'(noise))), 12));
    end
  endfunction

  // Data symbols whose taps all lie in the first beats_stored window beats
  static function int symbols_in(int w, int t0, int beats_stored);
    int count = 0;
    for (int d = 0; d < DataCount; d++) begin
      int k = 64 + 64 * (d / 56) + 8 + (d % 56);
      int position = (t0 >> 4) + 2 * k;
      if (position + 2 - (32 - 2 * w) >= 2 * beats_stored) break;
      count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Demapping
  // ---------------------------------------------------------------------------
  static function bit [31:0] demap(input int z_i, input int z_q, input bit [26:0] modcod_entry);
    int        points, bits, modulation, llr_shift;
    longint    r1, r2, inner, outer_diag, outer_near, outer_far;
    longint    s_i[16];
    longint    s_q[16];
    longint    best0, best1, distance, llr;
    bit [31:0] packed_llrs;
    init();
    modulation = int'(modcod_entry[1:0]);
    llr_shift  = int'(modcod_entry[6:2]);
    r1         = longint'(modcod_entry[16:7]);
    r2         = longint'(modcod_entry[26:17]);

    // Constellation by label
    case (modulation)
      1: begin
        points = 8;
        bits   = 3;
        s_i    = '{362, 512, -512, -362, 0, 362, -362, 0, 0, 0, 0, 0, 0, 0, 0, 0};
        s_q    = '{362, 0, 0, -362, 512, -362, 362, -512, 0, 0, 0, 0, 0, 0, 0, 0};
      end
      2: begin
        points     = 16;
        bits       = 4;
        outer_diag = (11585 * r2 + 8192) >> 14;
        outer_near = (15826 * r2 + 8192) >> 14;
        outer_far  = (4240 * r2 + 8192) >> 14;
        inner      = (11585 * r1 + 8192) >> 14;
        for (int label = 0; label < 16; label++) begin
          longint pi, pq;
          case ((label >> 2) & 3)
            0: begin pi = outer_diag; pq = outer_diag; end
            1: begin pi = outer_near; pq = outer_far; end
            2: begin pi = outer_far;  pq = outer_near; end
            default: begin pi = inner; pq = inner; end
          endcase
          s_i[label] = ((label >> 1) & 1) ? -pi : pi;
          s_q[label] = (label & 1) ? -pq : pq;
        end
      end
      default: begin
        points = 4;
        bits   = 2;
        s_i    = '{362, 362, -362, -362, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
        s_q    = '{362, -362, 362, -362, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      end
    endcase

    // Label index holds b0 as its most significant bit
    packed_llrs = '0;
    for (int b = 0; b < bits; b++) begin
      best0 = -1;
      best1 = -1;
      for (int label = 0; label < points; label++) begin
        distance = (z_i - s_i[label]) * (z_i - s_i[label]) +
                   (z_q - s_q[label]) * (z_q - s_q[label]);
        if ((label >> (bits - 1 - b)) & 1) begin
          if (best1 < 0 || distance < best1) best1 = distance;
        end else begin
          if (best0 < 0 || distance < best0) best0 = distance;
        end
      end
      llr = (best1 - best0) >>> llr_shift;
      if (llr > 127) llr = 127;
      if (llr < -127) llr = -127;
      packed_llrs[8*b+:8] = 8'(llr);
    end
    return packed_llrs;
  endfunction

endclass
