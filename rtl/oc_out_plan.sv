// =============================================================================
// oc_out_plan.sv : plan stream header and records
// =============================================================================

module oc_out_plan
  import oc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Plan to emit
    input  logic                          start,
    input  sf_t                           sf,
    input  epoch_t                        epoch,
    input  logic                          cra_only,
    input  slot_count_t                   records,
    input  logic        [NumCarriers-1:0] enabled,
    output logic                          done,
    // Entries in slot order
    input  logic                          entry_valid,
    input  entry_t                        entry,
    output logic                          entry_ready,
    // Plan stream
    output logic        [      PlanW-1:0] tdata,
    output logic                          tvalid,
    input  logic                          tready,
    output logic                          tlast
);

  typedef enum logic [1:0] {
    PlanIdle    = 2'd0,
    PlanHeader  = 2'd1,
    PlanRecords = 2'd2
  } plan_state_e;

  plan_state_e state;
  slot_count_t remaining;
  logic        load;

  assign load        = !tvalid || tready;
  assign entry_ready = (state == PlanRecords) && load;

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  plan_header_t header;
  plan_record_t record;

  always_comb begin
    header          = '0;
    header.kind     = KindHeader;
    header.sf       = sf;
    header.epoch    = epoch;
    header.cra_only = cra_only;
    header.records  = records;
    header.enabled  = enabled;
  end

  always_comb begin
    record             = '0;
    record.kind        = KindRecord;
    record.sf          = sf;
    record.epoch       = epoch;
    record.tid         = entry.tid;
    record.carrier     = entry.carrier;
    record.start       = entry.start;
    record.burst_class = entry.burst_class;
    record.modcod      = entry.modcod;
    record.category    = entry.category;
    record.vbdc_bytes  = entry.vbdc_bytes;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= PlanIdle;
      remaining <= '0;
      done      <= 1'b0;
      tvalid    <= 1'b0;
      tlast     <= 1'b0;
      tdata     <= '0;
    end else begin
      done <= 1'b0;
      if (tvalid && tready) begin
        tvalid <= 1'b0;
      end

      case (state)
        PlanIdle: begin
          if (start) begin
            state <= PlanHeader;
          end
        end

        PlanHeader: begin
          if (load) begin
            tdata     <= header;
            tvalid    <= 1'b1;
            tlast     <= (records == '0);
            remaining <= records;
            if (records == '0) begin
              state <= PlanIdle;
              done  <= 1'b1;
            end else begin
              state <= PlanRecords;
            end
          end
        end

        PlanRecords: begin
          if (load && entry_valid) begin
            tdata     <= record;
            tvalid    <= 1'b1;
            tlast     <= (remaining == SlotCountW'(1));
            remaining <= remaining - 1'b1;
            if (remaining == SlotCountW'(1)) begin
              state <= PlanIdle;
              done  <= 1'b1;
            end
          end
        end

        default: state <= PlanIdle;
      endcase
    end
  end

endmodule
