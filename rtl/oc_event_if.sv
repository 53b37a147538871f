// =============================================================================
// oc_event_if.sv : counter increments and error events
// =============================================================================

interface oc_event_if;
  import oc_pkg::*;

  // oc_term
  logic             ingest_dropped;
  logic             vbdc_clipped;
  vbdc_clip_t       vbdc_clipped_bytes;
  logic             vbdc_discarded;
  vbdc_t            vbdc_discarded_bytes;

  // oc_mcs
  logic             no_usable_class;

  // oc_alloc
  logic [3:0]       unplaced;
  burst_count_t     unplaced_bursts;

  // oc_seq
  logic             plan_done;
  logic             plan_cra_only;
  logic             plan_skipped;
  logic             time_fault;
  logic [CountW-1:0] plan_cycles;

  // oc_out
  logic             plan_dropped;
  logic             vbdc_granted;
  logic             vbdc_dropped;
  logic [CountW-1:0] vbdc_bytes;
  logic             plan_emitted;
  slot_count_t      plan_records;

  modport term(
      output ingest_dropped,
      output vbdc_clipped,
      output vbdc_clipped_bytes,
      output vbdc_discarded,
      output vbdc_discarded_bytes
  );

  modport mcs(output no_usable_class);

  modport alloc(
      output unplaced,
      output unplaced_bursts
  );

  modport seq(
      output plan_done,
      output plan_cra_only,
      output plan_skipped,
      output time_fault,
      output plan_cycles
  );

  modport out(
      output plan_dropped,
      output vbdc_granted,
      output vbdc_dropped,
      output vbdc_bytes,
      output plan_emitted,
      output plan_records
  );

  modport cmd(
      input ingest_dropped,
      input vbdc_clipped,
      input vbdc_clipped_bytes,
      input vbdc_discarded,
      input vbdc_discarded_bytes,
      input no_usable_class,
      input unplaced,
      input unplaced_bursts,
      input plan_done,
      input plan_cra_only,
      input plan_skipped,
      input time_fault,
      input plan_cycles,
      input plan_dropped,
      input vbdc_granted,
      input vbdc_dropped,
      input vbdc_bytes,
      input plan_emitted,
      input plan_records
  );
endinterface
