// =============================================================================
// oc_out_list.sv : burst lists, one per enabled carrier
// =============================================================================

module oc_out_list
  import oc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Plan to emit
    input  logic                       start,
    input  sf_t                        sf,
    input  epoch_t                     epoch,
    input  logic     [NumCarriers-1:0] enabled,
    input  class_t   [NumCarriers-1:0] carrier_class,
    input  unit_t    [NumCarriers-1:0] carrier_records,
    output logic                       done,
    // Entries in slot order
    input  logic                       entry_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A list record leaves out carrier, class and VBDC bytes
    input  entry_t                     entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       entry_ready,
    // Burst-list stream
    output logic     [      ListW-1:0] tdata,
    output carrier_t                   tdest,
    output logic                       tvalid,
    input  logic                       tready,
    output logic                       tlast
);

  typedef enum logic [1:0] {
    ListIdle    = 2'd0,
    ListHeader  = 2'd1,
    ListRecords = 2'd2
  } list_state_e;

  list_state_e state;
  carrier_t    carrier;
  unit_t       remaining;
  unit_t       count;
  logic        load;

  assign load        = !tvalid || tready;
  assign entry_ready = (state == ListRecords) && load;
  assign count       = carrier_records[carrier];

  // ---------------------------------------------------------------------------
  // Carrier order
  // ---------------------------------------------------------------------------
  logic     [NumCarriers-1:0] later;
  logic                       first_found;
  carrier_t                   first_carrier;
  logic                       next_found;
  carrier_t                   next_carrier;

  always_comb begin
    for (int index = 0; index < NumCarriers; index++) begin
      later[index] = CarrierW'(index) > carrier;
    end
  end

  oc_out_first u_first (
      .bits (enabled),
      .found(first_found),
      .index(first_carrier)
  );

  oc_out_first u_next (
      .bits (enabled & later),
      .found(next_found),
      .index(next_carrier)
  );

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  list_header_t header;
  list_record_t record;

  always_comb begin
    header               = '0;
    header.kind          = KindHeader;
    header.sf            = sf;
    header.epoch         = epoch;
    header.carrier_class = carrier_class[carrier];
    header.records       = count;
  end

  always_comb begin
    record          = '0;
    record.kind     = KindRecord;
    record.tid      = entry.tid;
    record.start    = entry.start;
    record.modcod   = entry.modcod;
    record.category = entry.category;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic list_end;

  assign list_end = ((state == ListHeader) && load && (count == '0)) ||
      ((state == ListRecords) && load && entry_valid && (remaining == UnitW'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= ListIdle;
      carrier   <= '0;
      remaining <= '0;
      done      <= 1'b0;
      tvalid    <= 1'b0;
      tlast     <= 1'b0;
      tdata     <= '0;
      tdest     <= '0;
    end else begin
      done <= 1'b0;
      if (tvalid && tready) begin
        tvalid <= 1'b0;
      end

      case (state)
        ListIdle: begin
          if (start) begin
            carrier <= first_carrier;
            if (first_found) begin
              state <= ListHeader;
            end else begin
              done <= 1'b1;
            end
          end
        end

        ListHeader: begin
          if (load) begin
            tdata     <= header;
            tdest     <= carrier;
            tvalid    <= 1'b1;
            tlast     <= (count == '0);
            remaining <= count;
            if (count != '0) begin
              state <= ListRecords;
            end
          end
        end

        ListRecords: begin
          if (load && entry_valid) begin
            tdata     <= record;
            tdest     <= carrier;
            tvalid    <= 1'b1;
            tlast     <= (remaining == UnitW'(1));
            remaining <= remaining - 1'b1;
          end
        end

        default: state <= ListIdle;
      endcase

      // Next carrier or end of plan
      if (list_end) begin
        if (next_found) begin
          carrier <= next_carrier;
          state   <= ListHeader;
        end else begin
          state <= ListIdle;
          done  <= 1'b1;
        end
      end
    end
  end

endmodule
