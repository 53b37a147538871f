// =============================================================================
// oc_tables_if.sv : active bank tables and configuration
// =============================================================================

interface oc_tables_if;
  import oc_pkg::*;

  // Active bank, stable from one plan's swap to the next
  logic     [NumCarriers-1:0]              carrier_enable;
  class_t   [NumCarriers-1:0]              carrier_class;
  esn0_t    [NumModcods-1:0]               modcod_esn0_req;
  payload_t [NumModcods-1:0]               modcod_payload;
  recip_t   [NumModcods-1:0]               modcod_recip;
  logic     [NumGroups-1:0][SlotCountW-1:0] group_guarantee;
  logic     [NumGroups-1:0][SlotCountW-1:0] group_cap;
  logic     [NumGroups-1:0][WeightW-1:0]    group_weight;
  epoch_t                                  epoch;

  // Live configuration registers
  config_t                                 cfg;

  modport cmd(
      output carrier_enable,
      output carrier_class,
      output modcod_esn0_req,
      output modcod_payload,
      output modcod_recip,
      output group_guarantee,
      output group_cap,
      output group_weight,
      output epoch,
      output cfg
  );

  modport user(
      input carrier_enable,
      input carrier_class,
      input modcod_esn0_req,
      input modcod_payload,
      input modcod_recip,
      input group_guarantee,
      input group_cap,
      input group_weight,
      input epoch,
      input cfg
  );
endinterface
