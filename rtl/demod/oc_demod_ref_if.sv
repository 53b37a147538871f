// =============================================================================
// oc_demod_ref_if.sv : MODCOD bank reference taken and released
// =============================================================================

// Each pulse takes or gives back one reference of the named bank.
interface oc_demod_ref_if;
  logic take;
  logic take_bank;
  logic release_ref;
  logic release_bank;

  modport source(output take, output take_bank, output release_ref, output release_bank);
  modport regs(input take, input take_bank, input release_ref, input release_bank);
endinterface
