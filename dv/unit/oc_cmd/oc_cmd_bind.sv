// =============================================================================
// oc_cmd_bind.sv : command unit checker bind
// =============================================================================

bind oc_cmd oc_cmd_checker u_cmd_checker (
    .*,
    .write_fire (u_regs.write_fire),
    .write_error(u_regs.write_error),
    .read_fire  (u_regs.read_fire),
    .read_data  (u_regs.read_data),
    .read_error (u_regs.read_error)
);
