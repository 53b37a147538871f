// =============================================================================
// oc_planwr_if.sv : plan buffer writes and per-plan metadata
// =============================================================================

interface oc_planwr_if;
  import oc_pkg::*;

  // Metadata, valid with begin_plan
  logic                   begin_plan;
  logic                   bank;
  sf_t                    sf;
  epoch_t                 epoch;
  logic [NumCarriers-1:0] carrier_enable;
  class_t [NumCarriers-1:0] carrier_class;

  // Entry writes by slot index
  logic                   wr_valid;
  slot_t                  wr_slot;
  entry_t                 wr_entry;

  modport place(
      output begin_plan,
      output bank,
      output sf,
      output epoch,
      output carrier_enable,
      output carrier_class,
      output wr_valid,
      output wr_slot,
      output wr_entry
  );

  modport out(
      input begin_plan,
      input bank,
      input sf,
      input epoch,
      input carrier_enable,
      input carrier_class,
      input wr_valid,
      input wr_slot,
      input wr_entry
  );
endinterface
