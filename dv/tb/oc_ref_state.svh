// =============================================================================
// oc_ref_state.svh : table bank, terminal and demand records of the model
// =============================================================================

// -----------------------------------------------------------------------------
// One bank of carrier, MODCOD and group tables
// -----------------------------------------------------------------------------
class oc_ref_tables;
  bit          carrier_enable [NumCarriers];
  int unsigned carrier_class  [NumCarriers];
  int          modcod_req     [ NumModcods];
  int unsigned modcod_payload [ NumModcods];
  int unsigned group_weight   [  NumGroups];
  int unsigned group_guarantee[  NumGroups];
  int unsigned group_cap      [  NumGroups];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (carrier_enable[c]) begin
      carrier_enable[c] = 1'b0;
      carrier_class[c]  = 0;
    end
    foreach (modcod_req[m]) begin
      modcod_req[m]     = 0;
      modcod_payload[m] = 0;
    end
    foreach (group_weight[g]) begin
      group_weight[g]    = 0;
      group_guarantee[g] = 0;
      group_cap[g]       = 0;
    end
  endfunction

  function void copy(oc_ref_tables from);
    carrier_enable  = from.carrier_enable;
    carrier_class   = from.carrier_class;
    modcod_req      = from.modcod_req;
    modcod_payload  = from.modcod_payload;
    group_weight    = from.group_weight;
    group_guarantee = from.group_guarantee;
    group_cap       = from.group_cap;
  endfunction

  function int unsigned slots();
    int unsigned total = 0;
    foreach (carrier_enable[c]) if (carrier_enable[c]) total += NumUnits >> carrier_class[c];
    return total;
  endfunction

  function logic [NumCarriers-1:0] enabled_mask();
    logic [NumCarriers-1:0] mask = '0;
    foreach (carrier_enable[c]) mask[c] = carrier_enable[c];
    return mask;
  endfunction

  function bit class_has_carrier(int unsigned k);
    foreach (carrier_enable[c]) if (carrier_enable[c] && carrier_class[c] == k) return 1'b1;
    return 1'b0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Terminal record and Es/N0 state
// -----------------------------------------------------------------------------
class oc_ref_terminal;
  bit          present;
  bit          leaving;
  int unsigned group;
  int unsigned class_min;
  int unsigned cra_kbps;
  int unsigned rbdc_max_kbps;

  int unsigned rbdc_rate;
  sf_t         rbdc_stamp;
  bit          rbdc_live;
  int unsigned backlog;

  int          held;
  int          acc;
  bit          loaded;
  int unsigned run_count;
  int          run_min;

  function void clear();
    present   = 1'b0;
    leaving   = 1'b0;
    rbdc_live = 1'b0;
    backlog   = 0;
    loaded    = 1'b0;
    run_count = 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Scan result of one terminal
// -----------------------------------------------------------------------------
class oc_ref_demand;
  bit                           present;
  bit                           no_usable;
  int unsigned                  pref_class;
  bit          [NumClasses-1:0] usable;
  int unsigned                  modcod     [NumClasses];
  int unsigned                  payload    [NumClasses];
  int unsigned                  n_cra;
  int unsigned                  n_rbdc;
  int unsigned                  vbdc_bytes;
  int unsigned                  group;
  bit          [NumClasses-1:0] blocked;

  function void clear();
    present    = 1'b0;
    no_usable  = 1'b0;
    pref_class = 0;
    usable     = '0;
    blocked    = '0;
    n_cra      = 0;
    n_rbdc     = 0;
    vbdc_bytes = 0;
    foreach (modcod[k]) begin
      modcod[k]  = 0;
      payload[k] = 0;
    end
  endfunction
endclass
