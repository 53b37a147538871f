// =============================================================================
// oc_seq_time.sv : hub time count and sync checks
// =============================================================================

module oc_seq_time
  import oc_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           hub_tick,
    input  logic           hub_sf_sync,
    input  logic [SfW-1:0] hub_sf_number,
    output logic           time_valid,
    output sf_t            current_sf,
    output logic           time_changed,
    output logic           time_reloaded,
    output logic           time_first,
    output logic           time_fault
);

  localparam unit_t LastUnit = unit_t'(NumUnits - 1);

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  logic tick_q;
  logic sync_q;
  sf_t  number_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_q   <= 1'b0;
      sync_q   <= 1'b0;
      number_q <= '0;
    end else begin
      tick_q   <= hub_tick;
      sync_q   <= hub_sf_sync;
      number_q <= hub_sf_number;
    end
  end

  // ---------------------------------------------------------------------------
  // Sync classification
  // ---------------------------------------------------------------------------
  unit_t unit;
  logic  candidate_armed;
  sf_t   candidate_sf;
  unit_t candidate_unit;

  logic  wrap;
  logic  sync_agrees;
  logic  candidate_confirms;

  assign wrap = tick_q && (unit == LastUnit);
  assign sync_agrees = wrap && (number_q == current_sf + 1'b1);
  assign candidate_confirms = candidate_armed && tick_q && (candidate_unit == LastUnit) &&
      (number_q == candidate_sf + 1'b1);

  // ---------------------------------------------------------------------------
  // Count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_valid      <= 1'b0;
      current_sf      <= '0;
      unit            <= '0;
      time_changed    <= 1'b0;
      time_reloaded   <= 1'b0;
      time_first      <= 1'b0;
      time_fault      <= 1'b0;
      candidate_armed <= 1'b0;
      candidate_sf    <= '0;
      candidate_unit  <= '0;
    end else begin
      time_changed  <= 1'b0;
      time_reloaded <= 1'b0;
      time_first    <= 1'b0;
      time_fault    <= 1'b0;

      if (!time_valid) begin
        if (sync_q) begin
          time_valid    <= 1'b1;
          current_sf    <= number_q;
          unit          <= '0;
          time_changed  <= 1'b1;
          time_reloaded <= 1'b1;
          time_first    <= 1'b1;
        end
      end else begin
        // Free-running count
        if (tick_q) begin
          unit <= wrap ? '0 : unit + 1'b1;
        end
        if (wrap) begin
          current_sf   <= current_sf + 1'b1;
          time_changed <= 1'b1;
        end

        // Candidate for realignment
        if (candidate_armed && tick_q) begin
          if (candidate_unit == LastUnit) begin
            candidate_armed <= 1'b0;
          end else begin
            candidate_unit <= candidate_unit + 1'b1;
          end
        end

        // A disagreeing sync is counted as a fault even when it is the second
        // of a pair and realigns the count.
        if (sync_q && sync_agrees) begin
          candidate_armed <= 1'b0;
        end else if (sync_q) begin
          time_fault <= 1'b1;
          if (candidate_confirms) begin
            current_sf      <= number_q;
            unit            <= '0;
            time_changed    <= 1'b1;
            time_reloaded   <= 1'b1;
            candidate_armed <= 1'b0;
          end else begin
            candidate_armed <= 1'b1;
            candidate_sf    <= number_q;
            candidate_unit  <= '0;
          end
        end
      end
    end
  end

endmodule
