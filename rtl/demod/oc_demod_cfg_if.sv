// =============================================================================
// oc_demod_cfg_if.sv : register settings and MODCOD bank tags
// =============================================================================

interface oc_demod_cfg_if;
  import oc_demod_pkg::*;

  config_t                  cfg;
  logic        [1:0]        bank_valid;
  logic        [EpochW-1:0] bank_first[2];

  modport regs(output cfg, output bank_valid, output bank_first);
  modport unit(input cfg, input bank_valid, input bank_first);
endinterface
