// =============================================================================
// oc_tb_pkg.sv : testbench classes, reference model and tests
// =============================================================================

package oc_tb_pkg;
  import oc_pkg::*;

  `include "oc_tb_util.svh"
  `include "oc_tb_cfg.svh"
  `include "oc_tb_txn.svh"
  `include "oc_tb_items.svh"
  `include "oc_axil_master.svh"
  `include "oc_ingest_driver.svh"
  `include "oc_hub_driver.svh"
  `include "oc_hub_monitor.svh"
  `include "oc_ref_state.svh"
  `include "oc_ref_placer.svh"
  `include "oc_ref_passes.svh"
  `include "oc_ref_model.svh"
  `include "oc_scoreboard.svh"
  `include "oc_stream_sinks.svh"
  `include "oc_decision_check.svh"
  `include "oc_env.svh"
  `include "oc_test_base.svh"
  `include "oc_tests.svh"
  `include "oc_tests_tables.svh"
  `include "oc_tests_timing.svh"
  `include "oc_tests_demand.svh"
  `include "oc_tests_corner.svh"
  `include "oc_tests_limits.svh"
  `include "oc_test_select.svh"
endpackage
