// =============================================================================
// oc_demod_measure.svh : burst outcomes against the channel's true values
// =============================================================================

// One burst group as it left, for the checks of directed tests
typedef struct {
  longint      cycle;
  int unsigned carrier;
  int unsigned sf;
  int unsigned start;
  int unsigned header_status;
  int unsigned status;
  int unsigned written;
  int unsigned dropped;
  int          timing;
} oc_demod_outcome_t;

class oc_demod_measure;

  oc_demod_channel channel;

  // Group being received on each carrier
  bit              open        [Carriers];
  int unsigned     beats_in    [Carriers];
  logic [63:0]     header      [Carriers];
  logic [63:0]     estimate    [Carriers];
  int unsigned     llr_count   [Carriers];
  real             bit_errors  [Carriers];
  int unsigned     bit_count   [Carriers];
  oc_demod_burst_truth truth   [Carriers];

  // Outcomes
  int unsigned     status_count[8];
  int unsigned     groups;
  int unsigned     unmatched;
  int unsigned     present;
  int unsigned     detected;
  int unsigned     noise_windows;
  int unsigned     false_detections;
  longint          latency_max;
  int unsigned     latency_count;
  oc_demod_outcome_t outcomes  [$];

  // Ring occupancy seen from the ports: newest beat taken per carrier against
  // the oldest tap of each LLR beat as it leaves. UW regions waiting for the
  // engine and beats the pipeline never reads are not seen here, so the ring
  // monitor's figure is the one held to the bound.
  int              newest      [Carriers];
  logic [7:0]      newest_sf   [Carriers];
  int              occupancy_max;
  int              occupancy_carrier;

  // Sums by name: count, sum and sum of squares
  longint unsigned count       [string];
  real             sum         [string];
  real             squares     [string];

  // Bit errors by name
  real             errors      [string];
  longint unsigned bits        [string];

  function new(oc_demod_channel channel);
    this.channel = channel;
    clear_open();
  endfunction

  function void clear_open();
    foreach (open[c]) open[c] = 1'b0;
    foreach (newest[c]) newest[c] = -1;
  endfunction

  function void sample(int unsigned carrier, logic [7:0] sf, int unsigned symbol);
    newest[carrier]    = symbol;
    newest_sf[carrier] = sf;
  endfunction

  function void occupancy(int unsigned carrier, int unsigned symbol);
    int unsigned data_symbol;
    int          t0;
    int          position;
    int          oldest;
    int          slot;
    if (header[carrier][61:59] != 0 || newest[carrier] < 0) return;
    if (newest_sf[carrier] != header[carrier][29:22]) return;
    data_symbol = 64 + 64 * (symbol / 56) + 8 + symbol % 56;
    t0          = sext(32'(estimate[carrier][46:37]), 10) + 512;
    position    = (t0 >> 4) + 2 * int'(data_symbol);
    slot        = header[carrier][21:13] >> estimate[carrier][61:59];
    oldest      = slot * 1024 + ((position - 1) >> 1);
    if (newest[carrier] - oldest + 1 > occupancy_max) begin
      occupancy_max     = newest[carrier] - oldest + 1;
      occupancy_carrier = carrier;
    end
  endfunction

  function void add(string name, real value);
    if (!count.exists(name)) begin
      count[name]   = 0;
      sum[name]     = 0.0;
      squares[name] = 0.0;
    end
    count[name]++;
    sum[name] += value;
    squares[name] += value * value;
  endfunction

  function real mean(string name);
    if (!count.exists(name) || count[name] == 0) return 0.0;
    return sum[name] / count[name];
  endfunction

  function real rms(string name);
    if (!count.exists(name) || count[name] == 0) return 0.0;
    return $sqrt(squares[name] / count[name]);
  endfunction

  function longint unsigned samples(string name);
    return count.exists(name) ? count[name] : 0;
  endfunction

  // Standard error of the mean, from the spread of the values
  function real mean_error(string name);
    real spread;
    if (samples(name) < 2) return 0.0;
    spread = (squares[name] - sum[name] * sum[name] / count[name]) / (count[name] - 1);
    return spread > 0.0 ? $sqrt(spread / count[name]) : 0.0;
  endfunction

  static function string modulation_name(int unsigned modulation);
    case (modulation)
      1:       return "8psk";
      2:       return "16apsk";
      default: return "qpsk";
    endcase
  endfunction

  static function string esn0_name(real esn0_db);
    return $sformatf("%0.1f", esn0_db);
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  function void beat(longint cycle, logic [63:0] data, int unsigned carrier);
    case (data[63:62])
      2'd0: begin
        open[carrier]       = 1'b1;
        beats_in[carrier]   = 1;
        header[carrier]     = data;
        llr_count[carrier]  = 0;
        bit_errors[carrier] = 0.0;
        bit_count[carrier]  = 0;
        truth[carrier]      = null;
      end
      2'd1: begin
        int unsigned class_id;
        int unsigned start;
        int unsigned sf;
        if (!open[carrier]) return;
        estimate[carrier] = data;
        class_id          = data[61:59];
        start             = header[carrier][21:13];
        sf                = header[carrier][45:22];
        truth[carrier]    = channel.find(carrier, sf, start >> class_id);
      end
      2'd2: if (open[carrier]) llr(carrier, data);
      default: if (open[carrier]) trailer(cycle, carrier, data);
    endcase
  endfunction

  function void llr(int unsigned carrier, logic [63:0] data);
    oc_demod_burst_truth burst;
    int unsigned         symbol;
    int unsigned         width;
    burst = truth[carrier];
    llr_count[carrier]++;
    if (data[41:32] < DataSymbols) occupancy(carrier, data[41:32]);
    if (burst == null || !burst.present) return;
    symbol = data[41:32];
    if (symbol >= DataSymbols) return;
    width = oc_demod_channel::label_bits(burst.modulation);
    for (int b = 0; b < int'(width); b++) begin
      int value;
      value = sext(32'(data[8*b+:8]), 8);
      bit_count[carrier]++;
      if (value == 0) bit_errors[carrier] += 0.5;
      else if ((value < 0) != burst.labels[symbol][b]) bit_errors[carrier] += 1.0;
    end
  endfunction

  function void trailer(longint cycle, int unsigned carrier, logic [63:0] data);
    oc_demod_burst_truth burst;
    int unsigned         header_status;
    int unsigned         status;
    string               key;

    groups++;
    open[carrier] = 1'b0;
    header_status = header[carrier][61:59];
    status        = data[61:59];
    status_count[status]++;
    outcomes.push_back('{cycle, carrier, header[carrier][45:22], header[carrier][21:13],
                         header_status, status, data[36:27], data[46:37],
                         sext(32'(estimate[carrier][46:37]), 10)});
    burst = truth[carrier];
    if (burst == null) begin
      unmatched++;
      return;
    end
    if (burst.tid != header[carrier][58:46])
      tb_error("measure", $sformatf("%s: tid %0d, sent %0d", burst.name(), header[carrier][58:46],
                                    burst.tid));

    if (!burst.present) begin
      noise_windows++;
      if (header_status == 0) false_detections++;
      return;
    end
    if (header_status == 2 || header_status == 3 || header_status == 5) return;
    present++;
    key = {modulation_name(burst.modulation), "_", esn0_name(burst.esn0_db)};
    add({"detect_", esn0_name(burst.esn0_db)}, header_status == 0 ? 1.0 : 0.0);
    if (header_status != 0) return;
    detected++;

    add({"timing_", esn0_name(burst.esn0_db)},
        real'(sext(32'(estimate[carrier][46:37]), 10)) / 32.0 - burst.timing);
    add({"freq_", esn0_name(burst.esn0_db)},
        real'(sext(32'(estimate[carrier][36:21]), 16)) / 1048576.0 - burst.freq);
    if (status == 0)
      add({"esn0_", esn0_name(burst.esn0_db)},
          real'(sext(32'(data[58:47]), 12)) / 16.0 - burst.esn0_db);
    if (!errors.exists(key)) begin
      errors[key] = 0.0;
      bits[key]   = 0;
    end
    errors[key] += bit_errors[carrier];
    bits[key] += bit_count[carrier];
    if (bit_count[carrier] > 0) add({"burst_ber_", key}, bit_errors[carrier] / bit_count[carrier]);
    if (burst.last_beat_cycle >= 0) begin
      longint latency;
      latency = cycle - burst.last_beat_cycle;
      latency_count++;
      if (latency > latency_max) latency_max = latency;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function real ber(string key);
    if (!bits.exists(key) || bits[key] == 0) return -1.0;
    return errors[key] / bits[key];
  endfunction

  // Outcome of the group of a carrier, superframe and start, if one came out
  function bit find_outcome(int unsigned carrier, int unsigned sf, int unsigned start,
                            output oc_demod_outcome_t outcome);
    foreach (outcomes[i])
      if (outcomes[i].carrier == carrier && outcomes[i].sf == sf &&
          outcomes[i].start == start) begin
        outcome = outcomes[i];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  function void print_statuses();
    string text;
    text = "";
    for (int s = 0; s < 6; s++)
      if (status_count[s] != 0) text = {text, $sformatf(" %s %0d", status_name(s), status_count[s])};
    $display("measure: %0d groups,%s", groups, text);
  endfunction

endclass
