// =============================================================================
// oc_place_setup.sv : plan metadata and carrier slot bases
// =============================================================================

module oc_place_setup
  import oc_pkg::*;
#(
    parameter  int unsigned Carriers    = NumCarriers,
    parameter  int unsigned Units       = NumUnits,
    parameter  int unsigned Classes     = NumClasses,
    localparam int unsigned CarrierIdxW = $clog2(Carriers)
) (
    input logic clk,
    input logic rst_n,

    // Plan start
    input logic                     compute,
    input logic                     bank,
    input sf_t                      target,
    input epoch_t                   epoch,
    input logic   [NumCarriers-1:0] carrier_enable,
    input class_t [NumCarriers-1:0] carrier_class,

    // Plan state
    output logic                               ready,
    output logic                               clear,
    output logic  [ Classes-1:0][Carriers-1:0] class_carriers,
    output slot_t [Carriers-1:0]               base,

    // Metadata for the plan buffer
    output logic                     begin_plan,
    output logic                     meta_bank,
    output sf_t                      meta_sf,
    output epoch_t                   meta_epoch,
    output logic   [NumCarriers-1:0] meta_enable,
    output class_t [NumCarriers-1:0] meta_class
);

  typedef enum logic [1:0] {
    SetupIdle,
    SetupBases,
    SetupReady
  } setup_state_e;

  setup_state_e                   state;
  logic         [CarrierIdxW-1:0] carrier;
  slot_count_t                    sum;
  slot_count_t                    carrier_slots;

  // ---------------------------------------------------------------------------
  // Carrier metadata
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begin_plan     <= 1'b0;
      meta_bank      <= 1'b0;
      meta_sf        <= '0;
      meta_epoch     <= '0;
      meta_enable    <= '0;
      meta_class     <= '0;
      class_carriers <= '0;
    end else begin
      begin_plan <= compute;
      if (compute) begin
        meta_bank  <= bank;
        meta_sf    <= target;
        meta_epoch <= epoch;
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          meta_enable[c] <= (c < Carriers) & carrier_enable[c];
          meta_class[c]  <= (c < Carriers) ? carrier_class[c] : '0;
        end
        for (int unsigned k = 0; k < Classes; k++) begin
          for (int unsigned c = 0; c < Carriers; c++) begin
            class_carriers[k][c] <= carrier_enable[c] & (carrier_class[c] == class_t'(k));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot bases
  // ---------------------------------------------------------------------------
  // One carrier per cycle. The running sum never passes 4,096 because a
  // commit with more slots is refused.
  assign carrier_slots = meta_enable[carrier_t'(carrier)] ?
      slot_count_t'(Units >> meta_class[carrier_t'(carrier)]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= SetupIdle;
      carrier <= '0;
      sum     <= '0;
    end else if (compute) begin
      state   <= SetupBases;
      carrier <= '0;
      sum     <= '0;
    end else if (state == SetupBases) begin
      carrier <= carrier + 1'b1;
      sum     <= sum + carrier_slots;
      if (carrier == CarrierIdxW'(Carriers - 1)) begin
        state <= SetupReady;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == SetupBases) begin
      base[carrier] <= slot_t'(sum);
    end
  end

  assign ready = (state == SetupReady);
  assign clear = (state == SetupBases);

endmodule
