// =============================================================================
// oc_ref_placer.svh : occupancy, timelines and earliest fit of the model
// =============================================================================

class oc_ref_placer;

  oc_ref_tables                tables;
  bit           [NumUnits-1:0] occupied               [NumCarriers];
  int unsigned                 free_count             [ NumClasses] [   NumUnits];
  int unsigned                 class_carriers         [ NumClasses] [NumCarriers];
  int unsigned                 class_carrier_count    [ NumClasses];
  int unsigned                 base                   [NumCarriers];
  bit           [NumUnits-1:0] timeline[int unsigned];
  bit                          seeded[int unsigned];
  entry_t                      slot_entry             [   NumSlots];
  bit                          slot_used              [   NumSlots];

  int unsigned                 searches;
  int unsigned                 seed_rejects;

  // ---------------------------------------------------------------------------
  // Plan setup
  // ---------------------------------------------------------------------------
  function void begin_plan(oc_ref_tables tables);
    int unsigned running = 0;

    this.tables = tables;
    timeline.delete();
    seeded.delete();
    foreach (slot_used[i]) slot_used[i] = 1'b0;
    foreach (class_carrier_count[k]) class_carrier_count[k] = 0;
    foreach (free_count[k, u]) free_count[k][u] = 0;

    for (int unsigned c = 0; c < NumCarriers; c++) begin
      occupied[c] = '0;
      base[c]     = running;
      if (tables.carrier_enable[c]) begin
        int unsigned k = tables.carrier_class[c];
        class_carriers[k][class_carrier_count[k]] = c;
        class_carrier_count[k]++;
        running += NumUnits >> k;
        for (int unsigned s = 0; s < NumUnits; s += (1 << k)) free_count[k][s]++;
      end
    end
  endfunction

  function void seed(int unsigned tid);
    timeline[tid]    = '0;
    timeline[tid][0] = 1'b1;
    seeded[tid]      = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Earliest fit from the target, wrapping once
  // ---------------------------------------------------------------------------
  function bit fits(bit [NumUnits-1:0] line, int unsigned k, int unsigned start);
    if (free_count[k][start] == 0) return 1'b0;
    for (int unsigned u = start; u < start + (1 << k); u++) if (line[u]) return 1'b0;
    return 1'b1;
  endfunction

  function bit search(int unsigned tid, int unsigned k, int unsigned target,
                      output int unsigned carrier, output int unsigned start);
    bit          [NumUnits-1:0] line = timeline.exists(tid) ? timeline[tid] : '0;
    int unsigned                span = 1 << k;
    int unsigned                first = ((target + span - 1) >> k) << k;
    bit                         found = 1'b0;

    searches++;
    carrier = 0;
    start   = 0;
    for (int unsigned s = first; s < NumUnits && !found; s += span) begin
      if (fits(line, k, s)) begin
        found = 1'b1;
        start = s;
      end
    end
    for (int unsigned s = 0; s < first && !found; s += span) begin
      if (fits(line, k, s)) begin
        found = 1'b1;
        start = s;
      end
    end

    if (seeded.exists(tid) && free_count[k][0] != 0 && (!found || start != 0)) begin
      bit [NumUnits-1:0] unseeded = line;
      unseeded[0] = 1'b0;
      if ((target == 0 || !found) && fits(unseeded, k, 0)) seed_rejects++;
    end

    if (!found) return 1'b0;
    for (int unsigned i = 0; i < class_carrier_count[k]; i++) begin
      int unsigned c = class_carriers[k][i];
      if (!occupied[c][start]) begin
        carrier = c;
        break;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Occupancy, guard-dilated timeline and slot entry
  // ---------------------------------------------------------------------------
  function void place(int unsigned tid, int unsigned carrier, int unsigned start, int unsigned k,
                      int unsigned modcod, category_e category, int unsigned vbdc_bytes);
    bit          [NumUnits-1:0] line = timeline.exists(tid) ? timeline[tid] : '0;
    int unsigned                span = 1 << k;
    int unsigned                slot = base[carrier] + (start >> k);
    int                         first = int'(start) - 1;
    int                         last = int'(start + span);
    entry_t                     entry;

    occupied[carrier][start] = 1'b1;
    free_count[k][start]--;
    for (int u = first; u <= last; u++) if (u >= 0 && u < NumUnits) line[u] = 1'b1;
    timeline[tid]     = line;

    entry.tid         = tid_t'(tid);
    entry.carrier     = carrier_t'(carrier);
    entry.start       = unit_t'(start);
    entry.burst_class = class_t'(k);
    entry.modcod      = modcod_t'(modcod);
    entry.category    = category;
    entry.vbdc_bytes  = payload_t'(vbdc_bytes);
    if (slot_used[slot]) tb_error("model", $sformatf("slot %0d placed twice", slot));
    slot_used[slot]  = 1'b1;
    slot_entry[slot] = entry;
  endfunction

endclass
