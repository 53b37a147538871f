// =============================================================================
// oc_place.sv : burst placer
// =============================================================================

module oc_place
  import oc_pkg::*;
#(
    parameter int unsigned Carriers = NumCarriers,
    parameter int unsigned Units    = NumUnits,
    parameter int unsigned Rows     = NumSlots,
    parameter int unsigned Classes  = NumClasses
) (
    input logic                 clk,
    input logic                 rst_n,
          oc_burst_if.place     burst,
          oc_planwr_if.place    planwr,
          oc_plan_ctrl_if.place plan,
          oc_tables_if.user     tables
);

  localparam int unsigned GroupSize = (Units >= 32) ? 32 : (1 << $clog2(Units));
  localparam int unsigned Groups = (Units + GroupSize - 1) / GroupSize;
  localparam int unsigned SlotIdxW = $clog2(Units);
  localparam int unsigned CarrierIdxW = $clog2(Carriers);
  localparam int unsigned RowIdxW = $clog2(Rows);

  // ---------------------------------------------------------------------------
  // Plan setup
  // ---------------------------------------------------------------------------
  logic                               setup_ready;
  logic                               clear;
  logic  [ Classes-1:0][Carriers-1:0] class_carriers;
  slot_t [Carriers-1:0]               base;

  oc_place_setup #(
      .Carriers(Carriers),
      .Units   (Units),
      .Classes (Classes)
  ) u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .compute       (plan.compute),
      .bank          (plan.bank),
      .target        (plan.target),
      .epoch         (tables.epoch),
      .carrier_enable(tables.carrier_enable),
      .carrier_class (tables.carrier_class),
      .ready         (setup_ready),
      .clear         (clear),
      .class_carriers(class_carriers),
      .base          (base),
      .begin_plan    (planwr.begin_plan),
      .meta_bank     (planwr.bank),
      .meta_sf       (planwr.sf),
      .meta_epoch    (planwr.epoch),
      .meta_enable   (planwr.carrier_enable),
      .meta_class    (planwr.carrier_class)
  );

  // ---------------------------------------------------------------------------
  // Request accept
  // ---------------------------------------------------------------------------
  // The request is registered before it addresses the timeline RAM (stage 0),
  // so no path runs from the allocator into the macros. The next request
  // enters while the previous one is in stage 4. Its updates land at the end
  // of that cycle, before the new request reads the free-slot vectors
  // (stage 1) or the occupancy (stage 2), and its timeline row is forwarded.
  logic       accept;
  logic       stage0;
  logic       stage1;
  logic       stage2;
  logic       stage3;
  logic       stage4;
  burst_req_t request;

  assign burst.req_ready = setup_ready & ~(stage0 | stage1 | stage2 | stage3);
  assign accept          = burst.req_valid & burst.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage0 <= 1'b0;
      stage1 <= 1'b0;
      stage2 <= 1'b0;
      stage3 <= 1'b0;
      stage4 <= 1'b0;
    end else begin
      stage0 <= accept;
      stage1 <= stage0;
      stage2 <= stage1;
      stage3 <= stage2;
      stage4 <= stage3;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      request <= burst.req;
    end
  end

  // ---------------------------------------------------------------------------
  // Timeline rows
  // ---------------------------------------------------------------------------
  logic  [  Units-1:0] row;
  logic                found;
  logic  [RowIdxW-1:0] place_row;
  unit_t               start;

  oc_place_timeline #(
      .Units(Units),
      .Rows (Rows)
  ) u_timeline (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .stage0      (stage0),
      .read_row    (RowIdxW'(request.row)),
      .read_row_new(request.row_new),
      .stage1      (stage1),
      .row_new     (request.row_new),
      .seed        (request.seed_unit0),
      .row         (row),
      .place       (stage4 & found),
      .place_row   (place_row),
      .place_start (start),
      .place_class (request.burst_class)
  );

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  logic [      Units-1:0]                free_slots;
  logic [     Groups-1:0][GroupSize-1:0] column_select;
  logic [     Groups-1:0][ Carriers-1:0] column;
  logic [   SlotIdxW-1:0]                slot;
  logic [CarrierIdxW-1:0]                carrier;
  logic                                  last;
  logic                                  covers_last;

  oc_place_search #(
      .Carriers (Carriers),
      .Units    (Units),
      .Classes  (Classes),
      .GroupSize(GroupSize),
      .Groups   (Groups)
  ) u_search (
      .clk           (clk),
      .burst_class   (request.burst_class),
      .target        (request.target),
      .stage1        (stage1),
      .row           (row),
      .free_slots    (free_slots),
      .stage2        (stage2),
      .column_select (column_select),
      .column        (column),
      .class_carriers(class_carriers),
      .stage3        (stage3),
      .found         (found),
      .slot          (slot),
      .start         (start),
      .carrier       (carrier),
      .last          (last),
      .covers_last   (covers_last)
  );

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic [Classes-1:0] class_free;

  oc_place_occ #(
      .Carriers (Carriers),
      .Units    (Units),
      .Classes  (Classes),
      .GroupSize(GroupSize),
      .Groups   (Groups)
  ) u_occ (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .class_carriers(class_carriers),
      .free_class    (request.burst_class),
      .free_slots    (free_slots),
      .column_select (column_select),
      .column        (column),
      .take          (stage4 & found),
      .take_class    (request.burst_class),
      .take_slot     (slot),
      .take_carrier  (carrier),
      .take_last     (last),
      .class_free    (class_free)
  );

  assign burst.free = class_mask_t'(class_free);

  // ---------------------------------------------------------------------------
  // Row allocation
  // ---------------------------------------------------------------------------
  logic [RowIdxW-1:0] next_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_row <= '0;
    end else if (clear) begin
      next_row <= '0;
    end else if (stage4 && found && request.row_new) begin
      next_row <= next_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3) begin
      place_row <= request.row_new ? next_row : RowIdxW'(request.row);
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign burst.rsp_valid       = stage4;
  assign burst.rsp.fit         = found;
  assign burst.rsp.carrier     = carrier_t'(carrier);
  assign burst.rsp.start       = start;
  assign burst.rsp.row         = row_t'(place_row);
  assign burst.rsp.covers_last = covers_last;

  // ---------------------------------------------------------------------------
  // Plan entry
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      planwr.wr_valid <= 1'b0;
    end else begin
      planwr.wr_valid <= stage4 & found;
    end
  end

  always_ff @(posedge clk) begin
    if (stage4 && found) begin
      planwr.wr_slot              <= base[carrier] + slot_t'(slot);
      planwr.wr_entry.tid         <= request.tid;
      planwr.wr_entry.carrier     <= carrier_t'(carrier);
      planwr.wr_entry.start       <= start;
      planwr.wr_entry.burst_class <= request.burst_class;
      planwr.wr_entry.modcod      <= request.modcod;
      planwr.wr_entry.category    <= request.category;
      planwr.wr_entry.vbdc_bytes  <= request.vbdc_bytes;
    end
  end

endmodule
