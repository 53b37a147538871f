// =============================================================================
// tb_oc_demod_ref_model_pkg.sv : model classes for the model self-test
// =============================================================================

package tb_oc_demod_ref_model_pkg;
  `include "oc_demod_tb_util.svh"
  `include "oc_demod_ref_types.svh"
  `include "oc_demod_ref_dsp.svh"
  `include "oc_demod_ref_model.svh"
  `include "oc_demod_scoreboard.svh"
endpackage
