// =============================================================================
// oc_cmd_tables.sv : shadow and active table banks
// =============================================================================

module oc_cmd_tables
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shadow writes
    input logic     carrier_we,
    input carrier_t carrier_idx,
    input logic     carrier_enable,
    input class_t   carrier_class,

    input logic     modcod_we,
    input modcod_t  modcod_idx,
    input esn0_t    modcod_esn0_req,
    input payload_t modcod_payload,
    input recip_t   modcod_recip,

    input logic                    group_we,
    input group_t                  group_idx,
    input logic   [SlotCountW-1:0] group_guarantee,
    input logic   [SlotCountW-1:0] group_cap,
    input logic   [   WeightW-1:0] group_weight,

    // Commit
    input  logic bank_swap,
    output logic capacity_exceeded,

    // Active bank
    output logic     [NumCarriers-1:0]                 active_carrier_enable,
    output class_t   [NumCarriers-1:0]                 active_carrier_class,
    output esn0_t    [ NumModcods-1:0]                 active_modcod_esn0_req,
    output payload_t [ NumModcods-1:0]                 active_modcod_payload,
    output recip_t   [ NumModcods-1:0]                 active_modcod_recip,
    output logic     [  NumGroups-1:0][SlotCountW-1:0] active_group_guarantee,
    output logic     [  NumGroups-1:0][SlotCountW-1:0] active_group_cap,
    output logic     [  NumGroups-1:0][   WeightW-1:0] active_group_weight,
    output epoch_t                                     epoch
);

  localparam int unsigned ShadowSlotsW = $clog2(NumCarriers * NumUnits + 1);

  // ---------------------------------------------------------------------------
  // Shadow bank
  // ---------------------------------------------------------------------------
  logic     [ NumCarriers-1:0]                 shadow_carrier_enable;
  class_t   [ NumCarriers-1:0]                 shadow_carrier_class;
  esn0_t    [  NumModcods-1:0]                 shadow_modcod_esn0_req;
  payload_t [  NumModcods-1:0]                 shadow_modcod_payload;
  recip_t   [  NumModcods-1:0]                 shadow_modcod_recip;
  logic     [   NumGroups-1:0][SlotCountW-1:0] shadow_group_guarantee;
  logic     [   NumGroups-1:0][SlotCountW-1:0] shadow_group_cap;
  logic     [   NumGroups-1:0][   WeightW-1:0] shadow_group_weight;

  logic     [ShadowSlotsW-1:0]                 shadow_slots;
  logic     [ShadowSlotsW-1:0]                 old_slots;
  logic     [ShadowSlotsW-1:0]                 new_slots;

  // Class is at most 5 here because the executor refuses larger ones.
  function automatic logic [ShadowSlotsW-1:0] carrier_slots(logic enable, class_t rate_class);
    return enable ? ShadowSlotsW'(class_slots(rate_class)) : '0;
  endfunction

  assign old_slots = carrier_slots(
      shadow_carrier_enable[carrier_idx], shadow_carrier_class[carrier_idx]
  );
  assign new_slots = carrier_slots(carrier_enable, carrier_class);
  assign capacity_exceeded = (shadow_slots > ShadowSlotsW'(NumSlots));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_carrier_enable  <= '0;
      shadow_carrier_class   <= '0;
      shadow_modcod_esn0_req <= '0;
      shadow_modcod_payload  <= '0;
      shadow_modcod_recip    <= '0;
      shadow_group_guarantee <= '0;
      shadow_group_cap       <= '0;
      shadow_group_weight    <= '0;
      shadow_slots           <= '0;
    end else begin
      if (carrier_we) begin
        shadow_carrier_enable[carrier_idx] <= carrier_enable;
        shadow_carrier_class[carrier_idx]  <= carrier_class;
        shadow_slots                       <= shadow_slots - old_slots + new_slots;
      end
      if (modcod_we) begin
        shadow_modcod_esn0_req[modcod_idx] <= modcod_esn0_req;
        shadow_modcod_payload[modcod_idx]  <= modcod_payload;
        shadow_modcod_recip[modcod_idx]    <= modcod_recip;
      end
      if (group_we) begin
        shadow_group_guarantee[group_idx] <= group_guarantee;
        shadow_group_cap[group_idx]       <= group_cap;
        shadow_group_weight[group_idx]    <= group_weight;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active bank
  // ---------------------------------------------------------------------------
  // After a swap the shadow bank already equals the new active bank and
  // needs no reload.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_carrier_enable  <= '0;
      active_carrier_class   <= '0;
      active_modcod_esn0_req <= '0;
      active_modcod_payload  <= '0;
      active_modcod_recip    <= '0;
      active_group_guarantee <= '0;
      active_group_cap       <= '0;
      active_group_weight    <= '0;
      epoch                  <= '0;
    end else if (bank_swap) begin
      active_carrier_enable  <= shadow_carrier_enable;
      active_carrier_class   <= shadow_carrier_class;
      active_modcod_esn0_req <= shadow_modcod_esn0_req;
      active_modcod_payload  <= shadow_modcod_payload;
      active_modcod_recip    <= shadow_modcod_recip;
      active_group_guarantee <= shadow_group_guarantee;
      active_group_cap       <= shadow_group_cap;
      active_group_weight    <= shadow_group_weight;
      epoch                  <= epoch + 1'b1;
    end
  end

endmodule
