// =============================================================================
// oc_demod_plan_bind.sv : RAM checker bind of the burst plan unit testbench
// =============================================================================

// The plan's own checker is bound by dv/demod/checkers/oc_demod_binds_a.sv.
bind oc_ram_1rw oc_ram_checker #(
    .Depth(Depth)
) u_ram_checker (
    .clk       (clk),
    .read_en   (en & ~we),
    .read_addr (addr),
    .write_en  (en & we),
    .write_addr(addr)
);
