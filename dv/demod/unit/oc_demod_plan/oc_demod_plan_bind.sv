// =============================================================================
// oc_demod_plan_bind.sv : RAM checker binds of the burst plan unit testbench
// =============================================================================

// The plan's own checker is bound by dv/demod/checkers/oc_demod_binds_a.sv.
bind oc_ram_1r1w oc_ram_checker #(
    .Depth(Depth)
) u_ram_checker (
    .clk       (clk),
    .read_en   (re),
    .read_addr (raddr),
    .write_en  (we),
    .write_addr(waddr)
);

bind oc_ram_1r1w_mask oc_ram_checker #(
    .Depth(Depth)
) u_ram_checker (
    .clk       (clk),
    .read_en   (re),
    .read_addr (raddr),
    .write_en  (we),
    .write_addr(waddr)
);
