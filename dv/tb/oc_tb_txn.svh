// =============================================================================
// oc_tb_txn.svh : plan and burst-list transactions
// =============================================================================

typedef struct packed {
  tid_t      tid;
  unit_t     start;
  modcod_t   modcod;
  category_e category;
} list_entry_t;

typedef entry_t entry_queue_t[$];

function automatic string entry_string(entry_t entry);
  return $sformatf(
      "tid %0d c%0d s%0d k%0d m%0d cat %0d vb %0d",
      entry.tid,
      entry.carrier,
      entry.start,
      entry.burst_class,
      entry.modcod,
      entry.category,
      entry.vbdc_bytes
  );
endfunction

// -----------------------------------------------------------------------------
// One plan as the plan stream carries it
// -----------------------------------------------------------------------------
class oc_plan_txn;
  sf_t                               sf;
  epoch_t                            epoch;
  bit                                cra_only;
  int unsigned                       records;
  logic            [NumCarriers-1:0] enabled;
  entry_t                            entries      [          $];

  // Filled by the model only
  int unsigned                       carrier_class[NumCarriers];
  int unsigned                       unplaced_cra;
  int unsigned                       no_usable;

  longint unsigned                   first_cycle;
  longint unsigned                   last_cycle;

  function string header_string();
    return $sformatf(
        "sf %06h epoch %0d cra_only %0d records %0d enabled %016h",
        sf,
        epoch,
        cra_only,
        records,
        enabled
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// One carrier list of the burst-list stream
// -----------------------------------------------------------------------------
class oc_list_txn;
  sf_t         sf;
  epoch_t      epoch;
  int unsigned carrier;
  int unsigned carrier_class;
  int unsigned records;
  list_entry_t entries       [$];

  function string header_string();
    return $sformatf(
        "sf %06h epoch %0d carrier %0d class %0d records %0d",
        sf,
        epoch,
        carrier,
        carrier_class,
        records
    );
  endfunction
endclass
