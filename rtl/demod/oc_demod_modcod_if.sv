// =============================================================================
// oc_demod_modcod_if.sv : MODCOD entry read from the register banks
// =============================================================================

// The entry follows bank and index in the same cycle (flops in the registers).
interface oc_demod_modcod_if;
  import oc_demod_pkg::*;

  logic                 bank;
  logic [ModcodW-1:0]   index;
  modcod_entry_t        entry;

  modport regs(input bank, input index, output entry);
  modport user(output bank, output index, input entry);
endinterface
