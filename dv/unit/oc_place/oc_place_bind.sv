// =============================================================================
// oc_place_bind.sv : placer checker bind
// =============================================================================

bind oc_place oc_place_checker #(
    .Carriers(Carriers),
    .Units   (Units),
    .Rows    (Rows)
) u_place_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .compute       (plan.compute),
    .req_valid     (burst.req_valid),
    .req_ready     (burst.req_ready),
    .req           (burst.req),
    .rsp_valid     (burst.rsp_valid),
    .rsp           (burst.rsp),
    .begin_plan    (planwr.begin_plan),
    .carrier_enable(planwr.carrier_enable),
    .carrier_class (planwr.carrier_class),
    .wr_valid      (planwr.wr_valid),
    .wr_slot       (planwr.wr_slot),
    .wr_entry      (planwr.wr_entry),
    .row_read      (u_timeline.read),
    .row_write     (u_timeline.ram_we),
    .row_addr      (u_timeline.ram_addr),
    .row_from_ram  (stage1 & ~request.row_new & ~u_timeline.forward_q)
);
