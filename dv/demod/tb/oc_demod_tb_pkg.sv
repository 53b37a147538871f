// =============================================================================
// oc_demod_tb_pkg.sv : demodulator testbench classes, model and tests
// =============================================================================

package oc_demod_tb_pkg;
  import oc_demod_pkg::*;

  `include "oc_demod_tb_util.svh"
  `include "oc_demod_channel.svh"
  `include "oc_demod_plan.svh"
  `include "oc_demod_ref_types.svh"
  `include "oc_demod_ref_dsp.svh"
  `include "oc_demod_ref_model.svh"
  `include "oc_demod_scoreboard.svh"
  `include "oc_demod_axil_master.svh"
  `include "oc_demod_sources.svh"
  `include "oc_demod_sinks.svh"
  `include "oc_demod_measure.svh"
  `include "oc_demod_env.svh"
  `include "oc_demod_test_base.svh"
  `include "oc_demod_tests.svh"
  `include "oc_demod_tests_errors.svh"
  `include "oc_demod_tests_targets.svh"
  `include "oc_demod_tests_channel.svh"
  `include "oc_demod_tests_review.svh"
  `include "oc_demod_tests_directed.svh"
  `include "oc_demod_tests_side.svh"
  `include "oc_demod_tests_review2.svh"
  `include "oc_demod_tests_review3.svh"
  `include "oc_demod_tests_probe.svh"
  `include "oc_demod_tests_drain.svh"
  `include "oc_demod_tests_mix.svh"
  `include "oc_demod_tests_coverage.svh"
  `include "oc_demod_tests_storm.svh"
  `include "oc_demod_tests_pool.svh"
  `include "oc_demod_tests_tready.svh"
  `include "oc_demod_tests_head.svh"
  `include "oc_demod_tests_rate.svh"
  `include "oc_demod_tests_table.svh"
  `include "oc_demod_tests_jitter.svh"
  `include "oc_demod_tests_review4.svh"
  `include "oc_demod_test_select.svh"
endpackage
