// =============================================================================
// oc_demod_channel.svh : floating-point burst channel model
// =============================================================================

// -----------------------------------------------------------------------------
// One burst as sent, with the values the estimates are measured against
// -----------------------------------------------------------------------------
class oc_demod_burst_truth;

  int unsigned  carrier;
  int unsigned  sf;
  int unsigned  slot;
  int unsigned  start;
  int unsigned  class_id;
  int unsigned  tid;
  int unsigned  modcod;
  int unsigned  modulation;
  int unsigned  window;
  bit           present = 1'b1;

  // Offsets, in symbols and cycles per symbol, and Es/N0 in dB
  real          timing;
  real          freq;
  real          phase;
  real          esn0_db;
  real          amplitude;

  // Label of each data symbol, bit b holding label bit b
  byte unsigned labels      [DataSymbols];
  real          symbol_i    [BurstSymbols];
  real          symbol_q    [BurstSymbols];

  // Pulse taps of even and odd samples, index j + TapBias for j = offset - 16 - k
  real          taps        [2][];
  int           tap_first   [2];
  int           tap_last    [2];

  // Window beats, for the latency figure
  longint       last_beat_cycle = -1;

  function string name();
    return $sformatf("carrier %0d sf %06h slot %0d", carrier, sf, slot);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Channel: shaping, offsets, noise and quantization of every carrier
// -----------------------------------------------------------------------------
class oc_demod_channel;

  localparam int  PulseSpan  = 12;
  localparam int  NoiseSpan  = 16;
  localparam int  NoiseTaps  = 2 * NoiseSpan + 1;
  localparam int  TapBias    = PulseSpan + int'(WindowMax) + 2;
  localparam real Pi         = 3.14159265358979323846;
  localparam real Rolloff    = 0.2;

  // Unique word and pilots as sent
  logic [127:0]         uw    = 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D;
  logic [ 15:0]         pilot = 16'h4B1E;

  // Receive filter at two samples per symbol, unit energy
  real                  noise_taps [NoiseTaps];

  // Noise state of each carrier: rms in counts and the white samples of the filter
  real                  noise_rms  [Carriers];
  real                  line_i     [Carriers][NoiseTaps];
  real                  line_q     [Carriers][NoiseTaps];
  int unsigned          line_pos   [Carriers];

  // Bursts by carrier, superframe and slot
  oc_demod_burst_truth  bursts     [longint];

  // MODCOD entries as the bursts use them
  logic [26:0]          modcods    [Modcods];

  // Timing offsets drawn this far inside either window edge, in symbols,
  // when edge_far is above 0; uniform over the window otherwise
  real                  edge_near  = 0.0;
  real                  edge_far   = 0.0;

  longint unsigned      samples;
  longint unsigned      clipped;
  real                  peak;

  function new();
    real energy;
    energy = 0.0;
    for (int m = 0; m < NoiseTaps; m++) begin
      noise_taps[m] = root_raised_cosine(real'(m - NoiseSpan) / 2.0);
      energy += noise_taps[m] ** 2;
    end
    foreach (noise_taps[m]) noise_taps[m] /= $sqrt(energy);
    foreach (noise_rms[c]) noise_rms[c] = 100.0;
    foreach (modcods[m]) modcods[m] = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  static function real sinc(real t);
    if (t < 1.0e-9 && t > -1.0e-9) return 1.0;
    return $sin(Pi * t) / (Pi * t);
  endfunction

  // Transmit and receive filters together
  static function real raised_cosine(real t);
    real scaled;
    scaled = 2.0 * Rolloff * t;
    if (scaled * scaled > 1.0 - 1.0e-9 && scaled * scaled < 1.0 + 1.0e-9)
      return Pi / 4.0 * sinc(1.0 / (2.0 * Rolloff));
    return sinc(t) * $cos(Pi * Rolloff * t) / (1.0 - scaled * scaled);
  endfunction

  static function real root_raised_cosine(real t);
    real b;
    b = Rolloff;
    if (t < 1.0e-9 && t > -1.0e-9) return 1.0 - b + 4.0 * b / Pi;
    if ((4.0 * b * t) ** 2 > 1.0 - 1.0e-9 && (4.0 * b * t) ** 2 < 1.0 + 1.0e-9)
      return b / $sqrt(2.0) * ((1.0 + 2.0 / Pi) * $sin(Pi / (4.0 * b)) +
                               (1.0 - 2.0 / Pi) * $cos(Pi / (4.0 * b)));
    return ($sin(Pi * t * (1.0 - b)) + 4.0 * b * t * $cos(Pi * t * (1.0 + b))) /
           (Pi * t * (1.0 - (4.0 * b * t) ** 2));
  endfunction

  // ---------------------------------------------------------------------------
  // Constellations
  // ---------------------------------------------------------------------------
  static function int unsigned label_bits(int unsigned modulation);
    case (modulation)
      1:       return 3;
      2:       return 4;
      default: return 2;
    endcase
  endfunction

  // Point of a label at unit mean energy; r1 and r2 in 1/512 for 16APSK
  static function void map(int unsigned modulation, byte unsigned label, int unsigned r1,
                           int unsigned r2, output real i, output real q);
    real angles[8] = '{45.0, 0.0, 180.0, 225.0, 90.0, 315.0, 135.0, 270.0};
    real radius;
    real angle;
    int  row;

    case (modulation)
      1: begin
        // Table rows read b0 b1 b2 from the left
        row   = {label[0], label[1], label[2]};
        angle = angles[row] * Pi / 180.0;
        i     = $cos(angle);
        q     = $sin(angle);
      end
      2: begin
        case ({label[0], label[1]})
          2'b00:   begin radius = r2; angle = 45.0; end
          2'b01:   begin radius = r2; angle = 15.0; end
          2'b10:   begin radius = r2; angle = 75.0; end
          default: begin radius = r1; angle = 45.0; end
        endcase
        i = radius / 512.0 * $cos(angle * Pi / 180.0);
        q = radius / 512.0 * $sin(angle * Pi / 180.0);
        if (label[2]) i = -i;
        if (label[3]) q = -q;
      end
      default: begin
        i = label[0] ? -$sqrt(0.5) : $sqrt(0.5);
        q = label[1] ? -$sqrt(0.5) : $sqrt(0.5);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  static function longint key(int unsigned carrier, int unsigned sf, int unsigned slot);
    return (longint'(sf) << 16) | (longint'(carrier) << 9) | longint'(slot);
  endfunction

  // Noise level of a carrier such that signal and noise together have the rms
  // given at this Es/N0
  function void set_level(int unsigned carrier, real esn0_db, real rms = 400.0);
    noise_rms[carrier] = rms / $sqrt(1.0 + db_to_ratio(esn0_db));
  endfunction

  function oc_demod_burst_truth find(int unsigned carrier, int unsigned sf, int unsigned slot);
    longint index;
    index = key(carrier, sf, slot);
    if (!bursts.exists(index)) return null;
    return bursts[index];
  endfunction

  // Draws the offsets and symbols of a burst and files it
  function void add_burst(oc_demod_burst_truth burst);
    logic [26:0] entry;
    int unsigned bits;
    int unsigned r1;
    int unsigned r2;
    int unsigned data;

    entry            = modcods[burst.modcod];
    burst.modulation = entry[1:0] == 2'd3 ? 0 : entry[1:0];
    r1               = entry[16:7];
    r2               = entry[26:17];
    bits             = label_bits(burst.modulation);
    burst.amplitude  = noise_rms[burst.carrier] * $sqrt(db_to_ratio(burst.esn0_db));

    for (int unsigned k = 0; k < UwSymbols; k++) begin
      burst.symbol_i[k] = uw[2*k] ? -$sqrt(0.5) : $sqrt(0.5);
      burst.symbol_q[k] = uw[2*k+1] ? -$sqrt(0.5) : $sqrt(0.5);
    end
    data = 0;
    for (int unsigned k = UwSymbols; k < BurstSymbols; k++) begin
      int unsigned position;
      position = (k - UwSymbols) % BlockSymbols;
      if (position < PilotSymbols) begin
        burst.symbol_i[k] = pilot[2*position] ? -$sqrt(0.5) : $sqrt(0.5);
        burst.symbol_q[k] = pilot[2*position+1] ? -$sqrt(0.5) : $sqrt(0.5);
      end else begin
        burst.labels[data] = byte'($urandom & ((1 << bits) - 1));
        map(burst.modulation, burst.labels[data], r1, r2, burst.symbol_i[k], burst.symbol_q[k]);
        data++;
      end
    end

    for (int p = 0; p < 2; p++) begin
      burst.taps[p]      = new[2 * TapBias + 1];
      burst.tap_first[p] = $rtoi($floor(burst.timing - 0.5 * p - PulseSpan)) + 1;
      burst.tap_last[p]  = $rtoi($floor(burst.timing - 0.5 * p + PulseSpan));
      for (int j = burst.tap_first[p]; j <= burst.tap_last[p]; j++)
        burst.taps[p][j+TapBias] = raised_cosine(real'(j) + 0.5 * p - burst.timing);
    end
    bursts[key(burst.carrier, burst.sf, burst.slot)] = burst;
  endfunction

  // Burst with random offsets inside window w
  function oc_demod_burst_truth draw_burst(int unsigned carrier, int unsigned sf,
                                           int unsigned slot, int unsigned class_id,
                                           int unsigned window, real esn0_db);
    oc_demod_burst_truth burst = new();
    burst.carrier  = carrier;
    burst.sf       = sf;
    burst.slot     = slot;
    burst.start    = slot << class_id;
    burst.class_id = class_id;
    burst.window   = window;
    burst.esn0_db  = esn0_db;
    burst.timing   = uniform_range(-real'(window), real'(window));
    if (edge_far > 0.0) begin
      burst.timing = real'(window) - uniform_range(edge_near, edge_far);
      if ($urandom_range(0, 1) == 0) burst.timing = -burst.timing;
    end
    burst.freq     = uniform_range(-0.01, 0.01);
    burst.phase    = uniform_range(0.0, 2.0 * Pi);
    return burst;
  endfunction

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  function real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  // Next noise sample of a carrier, white noise through the receive filter
  function void noise(int unsigned carrier, output real i, output real q);
    real         deviation;
    int unsigned position;
    deviation = noise_rms[carrier] * $sqrt(0.5);
    position  = line_pos[carrier];
    line_i[carrier][position] = deviation * gauss();
    line_q[carrier][position] = deviation * gauss();
    i = 0.0;
    q = 0.0;
    for (int m = 0; m < NoiseTaps; m++) begin
      i += noise_taps[m] * line_i[carrier][position];
      q += noise_taps[m] * line_q[carrier][position];
      position = position == 0 ? NoiseTaps - 1 : position - 1;
    end
    line_pos[carrier] = line_pos[carrier] == NoiseTaps - 1 ? 0 : line_pos[carrier] + 1;
  endfunction

  // Signal of a burst at sample parity p of the beat at this slot offset
  function void signal(oc_demod_burst_truth burst, int unsigned offset, int p,
                       output real i, output real q);
    real sum_i;
    real sum_q;
    real t;
    real angle;
    int  first;
    int  last;

    sum_i = 0.0;
    sum_q = 0.0;
    first = burst.tap_first[p];
    last  = burst.tap_last[p];
    if (int'(offset) - 16 - last > int'(BurstSymbols) - 1 || int'(offset) - 16 - first < 0) begin
      i = 0.0;
      q = 0.0;
      return;
    end
    for (int j = first; j <= last; j++) begin
      int k;
      k = int'(offset) - 16 - j;
      if (k >= 0 && k < int'(BurstSymbols)) begin
        sum_i += burst.taps[p][j+TapBias] * burst.symbol_i[k];
        sum_q += burst.taps[p][j+TapBias] * burst.symbol_q[k];
      end
    end
    t     = real'(offset) + 0.5 * p;
    angle = burst.phase + 2.0 * Pi * burst.freq * t;
    i     = burst.amplitude * (sum_i * $cos(angle) - sum_q * $sin(angle));
    q     = burst.amplitude * (sum_i * $sin(angle) + sum_q * $cos(angle));
  endfunction

  function logic [11:0] quantize(real value);
    int code;
    if (value > 2047.0 || value < -2048.0) clipped++;
    if (value > peak) peak = value;
    if (-value > peak) peak = -value;
    code = value > 2047.0 ? 2047 : value < -2048.0 ? -2048 : int'(value);
    samples++;
    return 12'(code);
  endfunction

  // Sample beat of one carrier at a symbol index of superframe sf
  function logic [BeatW-1:0] beat(int unsigned carrier, int unsigned sf, int unsigned symbol);
    oc_demod_burst_truth burst;
    logic [BeatW-1:0]    data;
    real                 noise_i;
    real                 noise_q;
    real                 signal_i;
    real                 signal_q;

    burst = find(carrier, sf, symbol >> 10);
    if (burst != null && !burst.present) burst = null;
    for (int p = 0; p < 2; p++) begin
      noise(carrier, noise_i, noise_q);
      signal_i = 0.0;
      signal_q = 0.0;
      if (burst != null) signal(burst, symbol & 1023, p, signal_i, signal_q);
      data[24*p+:12]    = quantize(signal_i + noise_i);
      data[24*p+12+:12] = quantize(signal_q + noise_q);
    end
    return data;
  endfunction

endclass
