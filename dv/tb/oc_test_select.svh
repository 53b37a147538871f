// =============================================================================
// oc_test_select.svh : test selection by name
// =============================================================================

task automatic run_test(oc_env env);
  string  name;
  int     seed;
  oc_test test;

  if (!$value$plusargs("TEST=%s", name)) name = "smoke";
  if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
  void'($value$plusargs("VERBOSE=%d", tb_verbosity));
  tb_test_name = name;

  case (name)
    "smoke": begin
      oc_test_smoke t = new(env);
      test = t;
    end
    "cra_random": begin
      oc_test_cra_random t = new(env);
      test = t;
    end
    "commit": begin
      oc_test_commit t = new(env);
      test = t;
    end
    "reset": begin
      oc_test_reset t = new(env);
      test = t;
    end
    "edge": begin
      oc_test_edge t = new(env);
      test = t;
    end
    "time_fault": begin
      oc_test_time_fault t = new(env);
      test = t;
    end
    "esn0": begin
      oc_test_esn0 t = new(env);
      test = t;
    end
    "full": begin
      oc_test_full t = new(env);
      test = t;
    end
    "commit_random": begin
      oc_test_commit_random t = new(env);
      test = t;
    end
    "usable_class": begin
      oc_test_usable_class t = new(env);
      test = t;
    end
    "stage_commit": begin
      oc_test_stage_commit t = new(env);
      test = t;
    end
    "esn0_rules": begin
      oc_test_esn0_rules t = new(env);
      test = t;
    end
    "edge_guard": begin
      oc_test_edge_guard t = new(env);
      test = t;
    end
    "time_jump": begin
      oc_test_time_jump t = new(env);
      test = t;
    end
    "stall": begin
      oc_test_stall t = new(env);
      test = t;
    end
    "deadline": begin
      oc_test_deadline t = new(env);
      test = t;
    end
    "cmd_queue": begin
      oc_test_cmd_queue t = new(env);
      test = t;
    end
    "deficit_carry": begin
      oc_test_deficit_carry t = new(env);
      test = t;
    end
    "deficit_guarantee": begin
      oc_test_deficit_guarantee t = new(env);
      test = t;
    end
    "passes_random": begin
      oc_test_passes_random t = new(env);
      test = t;
    end
    "rbdc_timeout": begin
      oc_test_rbdc_timeout t = new(env);
      test = t;
    end
    "logoff_backlog": begin
      oc_test_logoff_backlog t = new(env);
      test = t;
    end
    "deadline_pass": begin
      oc_test_deadline_pass t = new(env);
      test = t;
    end
    "weight_zero": begin
      oc_test_weight_zero t = new(env);
      test = t;
    end
    "cap_guarantee": begin
      oc_test_cap_guarantee t = new(env);
      test = t;
    end
    "demand_load": begin
      oc_test_demand_load t = new(env);
      test = t;
    end
    "demand_full": begin
      oc_test_demand_full t = new(env);
      test = t;
    end
    "demand_stall": begin
      oc_test_demand_stall t = new(env);
      test = t;
    end
    "hold_commands": begin
      oc_test_hold_commands t = new(env);
      test = t;
    end
    "register_edges": begin
      oc_test_register_edges t = new(env);
      test = t;
    end
    "status_bits": begin
      oc_test_status_bits t = new(env);
      test = t;
    end
    "capacity": begin
      oc_test_capacity t = new(env);
      test = t;
    end
    "ingest_ready": begin
      oc_test_ingest_ready t = new(env);
      test = t;
    end
    "logon_spacing": begin
      oc_test_logon_spacing t = new(env);
      test = t;
    end
    "no_carrier": begin
      oc_test_no_carrier t = new(env);
      test = t;
    end
    "early_logon": begin
      oc_test_early_logon t = new(env);
      test = t;
    end
    "lead_change": begin
      oc_test_lead_change t = new(env);
      test = t;
    end
    "abort_cra": begin
      oc_test_abort_cra t = new(env);
      test = t;
    end
    "drain_commands": begin
      oc_test_drain_commands t = new(env);
      test = t;
    end
    "reset_in_plan": begin
      oc_test_reset_in_plan t = new(env);
      test = t;
    end
    "realign_drain": begin
      oc_test_realign_drain t = new(env);
      test = t;
    end
    "vbdc_limit": begin
      oc_test_vbdc_limit t = new(env);
      test = t;
    end
    "vbdc_drop": begin
      oc_test_vbdc_drop t = new(env);
      test = t;
    end
    "worst_plan": begin
      oc_test_worst_plan t = new(env);
      test = t;
    end
    "stream_rate": begin
      oc_test_stream_rate t = new(env);
      test = t;
    end
    default: begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test");
    end
  endcase
  test.run();
  if (tb_errors != 0) $fatal(1, "%0d errors", tb_errors);
endtask
