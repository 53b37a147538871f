// =============================================================================
// oc_demod_scoreboard.svh : burst output and report checks against the model
// =============================================================================

// ---------------------------------------------------------------------------
// One burst group as seen on m_burst
// ---------------------------------------------------------------------------
class oc_demod_seen_group;

  int unsigned carrier;
  longint      first_cycle;
  int unsigned beats;
  bit   [63:0] header;
  bit   [63:0] estimate;
  bit   [63:0] trailer;
  int unsigned symbol      [$];
  bit   [31:0] word        [$];

  function bit [23:0] sf();
    return header[45:22];
  endfunction

  function int unsigned start();
    return header[21:13];
  endfunction

endclass

// ---------------------------------------------------------------------------
// Scoreboard
// ---------------------------------------------------------------------------
class oc_demod_scoreboard;

  oc_demod_ref_model  model;

  // ---------------------------------------------------------------------------
  // Knobs for outcomes that hang on the block's timing
  // ---------------------------------------------------------------------------
  bit                 allow_burst_drop;
  bit                 allow_llr_drop;
  bit                 allow_report_drop;
  bit                 allow_overrun;
  bit                 allow_late_gap;
  int unsigned        max_messages = 20;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  oc_demod_seen_group assembling      [64];
  oc_demod_seen_group waiting         [64][$];
  int unsigned        owed            [bit [63:0]];
  int unsigned        early           [bit [63:0]];

  int unsigned        errors;
  int unsigned        groups_matched;
  int unsigned        groups_relaxed;
  int unsigned        llr_checked;
  int unsigned        reports_matched;
  int unsigned        lost_at_reset;
  int unsigned        races_late;
  int unsigned        races_found;

  // What the counters must show, from the output seen since reset
  int unsigned        trailers_seen;
  int unsigned        detected_seen;
  int unsigned        status_seen     [8];
  int unsigned        bursts_dropped;
  int unsigned        llr_dropped;
  int unsigned        reports_dropped;

  function new(oc_demod_ref_model model);
    this.model = model;
    clear_counts();
  endfunction

  function void clear_counts();
    trailers_seen   = 0;
    detected_seen   = 0;
    bursts_dropped  = 0;
    llr_dropped     = 0;
    reports_dropped = 0;
    foreach (status_seen[s]) status_seen[s] = 0;
  endfunction

  function void mismatch(string text);
    errors++;
    if (errors <= max_messages) $display("ERROR demod scoreboard: %s", text);
    else if (errors == max_messages + 1)
      $display("ERROR demod scoreboard: further mismatches counted, not printed");
  endfunction

  static function string status_name(int status);
    case (status)
      0: return "OK";
      1: return "MISSED";
      2: return "LATE";
      3: return "GAP";
      4: return "OVERRUN";
      5: return "NO_EPOCH";
      default: return $sformatf("code %0d", status);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Burst beats
  // ---------------------------------------------------------------------------
  function void observe_burst(longint cycle, bit [63:0] data, bit [5:0] dest, bit last);
    oc_demod_seen_group group;
    bit [1:0] kind;
    model.advance(cycle);
    kind  = data[63:62];
    group = assembling[dest];

    if (kind == oc_demod_pkg::KindHeader) begin
      if (group != null)
        mismatch($sformatf("carrier %0d sf %06h start %0d: new header after %0d beats, no trailer",
                           dest, group.sf(), group.start(), group.beats));
      group             = new();
      group.carrier     = dest;
      group.first_cycle = cycle;
      group.header      = data;
      group.beats       = 1;
      assembling[dest]  = group;
      if (last) mismatch($sformatf("carrier %0d: TLAST on a header beat", dest));
      return;
    end

    if (group == null) begin
      mismatch($sformatf("carrier %0d: beat of kind %0d outside a group", dest, kind));
      return;
    end
    group.beats++;

    if (group.beats == 2) begin
      if (kind != oc_demod_pkg::KindEstimate)
        mismatch($sformatf("carrier %0d sf %06h start %0d: second beat of kind %0d", dest,
                           group.sf(), group.start(), kind));
      group.estimate = data;
    end else if (kind == oc_demod_pkg::KindLlr) begin
      if (data[61:42] != 0)
        mismatch($sformatf("carrier %0d sf %06h start %0d: LLR beat reserved bits %h", dest,
                           group.sf(), group.start(), data[61:42]));
      group.symbol.push_back(data[41:32]);
      group.word.push_back(data[31:0]);
    end else if (kind == oc_demod_pkg::KindTrailer) begin
      group.trailer = data;
      if (!last)
        mismatch($sformatf("carrier %0d sf %06h start %0d: trailer without TLAST", dest,
                           group.sf(), group.start()));
    end else begin
      mismatch($sformatf("carrier %0d sf %06h start %0d: beat %0d of kind %0d", dest,
                         group.sf(), group.start(), group.beats, kind));
    end

    if (last && kind != oc_demod_pkg::KindTrailer)
      mismatch($sformatf("carrier %0d sf %06h start %0d: TLAST on a beat of kind %0d", dest,
                         group.sf(), group.start(), kind));

    if (kind == oc_demod_pkg::KindTrailer || last) begin
      assembling[dest] = null;
      waiting[dest].push_back(group);
      match(dest);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Matching
  // ---------------------------------------------------------------------------
  function int find_group(oc_demod_ref_group groups[$], oc_demod_seen_group seen);
    foreach (groups[i]) if (groups[i].sf == seen.sf() && groups[i].start == seen.start()) return i;
    return -1;
  endfunction

  function int find_handle(oc_demod_ref_group groups[$], oc_demod_ref_group group);
    foreach (groups[i]) if (groups[i] == group) return i;
    return -1;
  endfunction

  // Of two twins, the LATE one stands for a LATE header and the other for
  // any other header. Of a found group and the GAP twin of its bank close,
  // the one whose header status is seen is taken, and the first found when
  // both match, because both then carry the same beats.
  static function oc_demod_ref_group pick_twin(oc_demod_ref_group expected,
                                               oc_demod_seen_group seen);
    bit       late;
    bit [2:0] status;
    status = seen.header[61:59];
    late   = status == oc_demod_pkg::StatusLate;
    if (expected.twin == null) return expected;
    if ((expected.status == oc_demod_pkg::StatusLate) != late) return expected.twin;
    if (!late && expected.twin.status != oc_demod_pkg::StatusLate &&
        expected.header_status != status && expected.twin.header_status == status)
      return expected.twin;
    return expected;
  endfunction

  // The twin not taken is withdrawn
  function void settle_twin(oc_demod_ref_group chosen);
    int index;
    if (chosen.twin == null && !chosen.twin_later) return;
    if (chosen.status == oc_demod_pkg::StatusLate) races_late++;
    else races_found++;
    chosen.matched = 1;
    if (chosen.twin == null) return;
    chosen.twin.withdrawn = 1;
    index = find_handle(model.side[chosen.carrier], chosen.twin);
    if (index >= 0) model.side[chosen.carrier].delete(index);
    index = find_handle(model.in_order[chosen.carrier], chosen.twin);
    if (index >= 0) model.in_order[chosen.carrier].delete(index);
  endfunction

  function void match(int carrier);
    oc_demod_seen_group seen;
    oc_demod_ref_group  expected;
    int                 found;
    while (waiting[carrier].size() > 0) begin
      seen     = waiting[carrier][0];
      expected = null;

      // Out-of-order groups first, then the carrier's slot order
      found = find_group(model.side[carrier], seen);
      if (found >= 0) expected = model.side[carrier][found];
      else begin
        found = find_group(model.in_order[carrier], seen);
        if (found >= 0) expected = model.in_order[carrier][found];
      end

      // A twin whose window is still open is waited for
      if (expected != null) begin
        expected = pick_twin(expected, seen);
        found    = find_handle(model.side[carrier], expected);
        if (found >= 0) model.side[carrier].delete(found);
        else begin
          found = find_handle(model.in_order[carrier], expected);
          if (found < 0) expected = null;
          for (int i = 0; i < found; i++) skip(model.in_order[carrier][i], "before a later group");
          for (int i = 0; i < found; i++) void'(model.in_order[carrier].pop_front());
          if (found >= 0) void'(model.in_order[carrier].pop_front());
        end
        if (expected != null) settle_twin(expected);
      end

      if (expected == null) begin
        if (!model.superframe_settled(seen.sf())) return;
        mismatch($sformatf("carrier %0d sf %06h start %0d: group not expected (status %s)",
                           carrier, seen.sf(), seen.start(), status_name(seen.header[61:59])));
        void'(waiting[carrier].pop_front());
        continue;
      end

      compare(expected, seen);
      void'(waiting[carrier].pop_front());
    end
  endfunction

  // An expected group that never came out. Twins stand for one record, so
  // the twin of a skipped group is withdrawn and not counted again.
  function void skip(oc_demod_ref_group expected, string where);
    if (expected.withdrawn) return;
    if (expected.twin != null) expected.twin.withdrawn = 1;
    if (allow_burst_drop) begin
      bursts_dropped++;
      tb_note(1, "scoreboard", $sformatf("%s: group dropped %s (status %s)", expected.name(),
                                         where, status_name(expected.status)));
    end else
      mismatch($sformatf("%s: group missing %s (status %s)", expected.name(), where,
                         status_name(expected.status)));
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison of one group
  // ---------------------------------------------------------------------------
  function void compare(oc_demod_ref_group expected, oc_demod_seen_group seen);
    string              name;
    bit          [ 2:0] trailer_status, header_status;
    bit                 relaxed;
    bit          [63:0] unsearched;
    bit          [63:0] header_masked, expected_masked;
    int unsigned        written, dropped, count, previous;
    int                 esn0;
    bit signed   [11:0] seen_esn0;
    name           = expected.name();
    trailer_status = seen.trailer[61:59];
    header_status  = seen.header[61:59];
    relaxed        = 0;
    count          = expected.llr_count;

    // Trailer status, then the header beats
    if (trailer_status != expected.status && !expected.alternative[trailer_status]) begin
      if ((trailer_status == oc_demod_pkg::StatusOverrun && allow_overrun) ||
          (trailer_status == oc_demod_pkg::StatusGap && allow_late_gap))
        relaxed = 1;
      else
        mismatch($sformatf("%s: trailer status %s, expected %s", name,
                           status_name(trailer_status), status_name(expected.status)));
    end else if (trailer_status == oc_demod_pkg::StatusGap && allow_late_gap &&
                 expected.order == GroupInOrder) begin
      // A window already cut by a skip can still lose its search and LLRs
      // to the n + 2 close
      relaxed = 1;
    end
    if (relaxed) groups_relaxed++;

    if (header_status != expected.header_status && !expected.alternative[header_status] &&
        !(relaxed && header_status == trailer_status))
      mismatch($sformatf("%s: header status %s, expected %s", name, status_name(header_status),
                         status_name(expected.header_status)));
    header_masked   = seen.header;
    expected_masked = expected.header;
    header_masked[61:59]   = '0;
    expected_masked[61:59] = '0;
    if (header_masked != expected_masked)
      mismatch($sformatf("%s: header %h, expected %h", name, seen.header, expected.header));

    unsearched = oc_demod_pkg::pack_estimate(expected.class_id[2:0], '0, 1'b0);
    if (seen.estimate != expected.estimate && !(relaxed && seen.estimate == unsearched))
      mismatch($sformatf("%s: %s, expected %s", name, estimate_string(seen.estimate),
                         estimate_string(expected.estimate)));

    // LLR beats by symbol number
    written  = seen.symbol.size();
    previous = 0;
    foreach (seen.symbol[i]) begin
      int unsigned symbol;
      symbol = seen.symbol[i];
      if (symbol >= count) begin
        mismatch($sformatf("%s: LLR beat for symbol %0d, expected %0d beats", name, symbol, count));
        break;
      end
      if (i > 0 && symbol <= previous) begin
        mismatch($sformatf("%s: LLR symbol %0d after %0d", name, symbol, previous));
        break;
      end
      if (!allow_llr_drop && symbol != i) begin
        mismatch($sformatf("%s: LLR beat %0d holds symbol %0d", name, i, symbol));
        break;
      end
      if (seen.word[i] != expected.llr[symbol])
        mismatch($sformatf("%s: LLR symbol %0d %h, expected %h", name, symbol, seen.word[i],
                           expected.llr[symbol]));
      previous = symbol;
      llr_checked++;
    end

    // Trailer fields
    dropped = seen.trailer[46:37];
    if (seen.trailer[36:27] != written)
      mismatch($sformatf("%s: trailer llrs %0d, %0d LLR beats seen", name, seen.trailer[36:27],
                         written));
    if (dropped != 0 && !allow_llr_drop)
      mismatch($sformatf("%s: trailer dropped %0d", name, dropped));
    if (relaxed ? dropped + written > count : dropped + written != count)
      mismatch($sformatf("%s: dropped %0d + written %0d LLR beats, expected %0d", name, dropped,
                         written, count));
    esn0 = (trailer_status == oc_demod_pkg::StatusOk) ? expected.esn0 : 0;
    seen_esn0 = seen.trailer[58:47];
    if (seen.trailer != oc_demod_pkg::pack_trailer(trailer_status, esn0[11:0], seen.trailer[46:37],
                                                    seen.trailer[36:27]))
      mismatch($sformatf("%s: trailer %h (esn0 %0d), expected esn0 %0d", name, seen.trailer,
                         seen_esn0, esn0));

    // Counts the counters must show
    trailers_seen++;
    status_seen[trailer_status]++;
    if (header_status == oc_demod_pkg::StatusOk) detected_seen++;
    llr_dropped += dropped;
    groups_matched++;
    expected.matched = 1;
    if (trailer_status == oc_demod_pkg::StatusOk) owe(expected.report());
  endfunction

  // Fields go through sized locals first, because the simulator can print a
  // signed part-select of the beat with the bits above it.
  static function string estimate_string(bit [63:0] beat);
    bit signed [11:0] metric;
    bit signed [ 9:0] timing;
    bit signed [15:0] freq;
    metric = beat[58:47];
    timing = beat[46:37];
    freq   = beat[36:21];
    return $sformatf("estimate metric %0d timing %0d freq %0d phase %0d", metric, timing, freq,
                     beat[20:5]);
  endfunction

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  function void owe(bit [63:0] report);
    if (early.exists(report) && early[report] > 0) begin
      early[report]--;
      if (early[report] == 0) early.delete(report);
      reports_matched++;
    end else if (owed.exists(report)) owed[report]++;
    else owed[report] = 1;
  endfunction

  // A report may leave before its trailer, so it waits for it here
  function void observe_report(longint cycle, bit [63:0] data);
    model.advance(cycle);
    if (owed.exists(data) && owed[data] > 0) begin
      owed[data]--;
      if (owed[data] == 0) owed.delete(data);
      reports_matched++;
    end else if (early.exists(data)) early[data]++;
    else early[data] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  function void observe_write(longint cycle, bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    if (!model.axil_write(cycle, addr, data, resp))
      mismatch($sformatf("write %03h = %08h: response %0d not expected", addr, data, resp));
  endfunction

  function void observe_read(longint cycle, bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    bit known;
    bit [31:0] low, high;
    if (resp != 2'b00) mismatch($sformatf("read %03h: response %0d", addr, resp));
    model.read_range(cycle, addr, known, low, high);
    if (!known) return;
    if (addr[11:2] == 10'h001) begin
      // STATUS: every bit between its two bounds
      if ((data & ~high) != 0 || (low & ~data) != 0)
        mismatch($sformatf("read STATUS %08h, bits between %08h and %08h expected", data, low,
                           high));
    end else if (data < low || data > high)
      mismatch($sformatf("read %03h = %08h, expected %08h to %08h", addr, data, low, high));
  endfunction

  // Counters read when the block is quiet, after final_check
  function void check_counters(bit [31:0] values[14]);
    int unsigned expected[14];
    expected[0]  = trailers_seen;
    expected[1]  = detected_seen;
    expected[2]  = status_seen[1];
    expected[3]  = status_seen[2];
    expected[4]  = status_seen[3];
    expected[5]  = status_seen[4];
    expected[6]  = status_seen[5];
    expected[7]  = bursts_dropped;
    expected[8]  = llr_dropped;
    expected[9]  = reports_dropped;
    for (int n = 10; n < 14; n++) expected[n] = model.known_count(n);
    for (int n = 0; n < 14; n++)
      if (values[n] != expected[n])
        mismatch($sformatf("counter %0d = %0d, expected %0d", n, values[n], expected[n]));
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and end
  // ---------------------------------------------------------------------------
  // Bursts in flight at reset are lost without output
  function void reset(longint cycle);
    model.flush();
    for (int c = 0; c < 64; c++) begin
      match(c);
      if (assembling[c] != null) lost_at_reset++;
      assembling[c] = null;
      lost_at_reset += waiting[c].size() + model.in_order[c].size() + model.side[c].size();
      waiting[c].delete();
    end
    owed.delete();
    early.delete();
    model.reset(cycle);
    clear_counts();
  endfunction

  function void final_check();
    model.flush();
    for (int c = 0; c < 64; c++) begin
      match(c);
      if (assembling[c] != null)
        mismatch($sformatf("carrier %0d sf %06h start %0d: group without trailer", c,
                           assembling[c].sf(), assembling[c].start()));
      for (int i = 0; i < waiting[c].size(); i++)
        mismatch($sformatf("carrier %0d sf %06h start %0d: group not expected (status %s)", c,
                           waiting[c][i].sf(), waiting[c][i].start(),
                           status_name(waiting[c][i].header[61:59])));
      waiting[c].delete();
      for (int i = 0; i < model.in_order[c].size(); i++) skip(model.in_order[c][i], "at the end");
      for (int i = 0; i < model.side[c].size(); i++) begin
        oc_demod_ref_group late;
        late = model.side[c][i];
        if (late.twin_later && late.twin == null) races_found++;
        else skip(late, "at the end");
      end
      model.in_order[c].delete();
      model.side[c].delete();
    end
    foreach (owed[report]) begin
      if (allow_report_drop) reports_dropped += owed[report];
      else
        mismatch($sformatf("report %h missing (tid %0d esn0 %0d), %0d of them", report,
                           report[44:32], $signed(report[11:0]), owed[report]));
    end
    foreach (early[report])
      mismatch($sformatf("report %h not expected, %0d of them", report, early[report]));
    owed.delete();
    early.delete();
  endfunction

  function string summary();
    return $sformatf({"demod scoreboard: %0d groups (%0d relaxed), %0d LLR beats, %0d reports ",
                      "matched, %0d bursts, %0d LLR beats and %0d reports dropped, %0d lost at ",
                      "reset, %0d uncertain bank writes, %0d records taken during their ",
                      "lookup (%0d LATE, %0d found), %0d errors"},
                     groups_matched, groups_relaxed, llr_checked, reports_matched, bursts_dropped,
                     llr_dropped, reports_dropped, lost_at_reset, model.uncertain_writes,
                     model.lookup_races, races_late, races_found, errors);
  endfunction

endclass
