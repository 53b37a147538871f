// =============================================================================
// oc_demod_uw_bind.sv : FIFO checker binds for the UW engine testbench
// =============================================================================

bind oc_fifo oc_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
