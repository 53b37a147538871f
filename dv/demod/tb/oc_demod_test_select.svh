// =============================================================================
// oc_demod_test_select.svh : test selection by name
// =============================================================================

task automatic run_test(oc_demod_env env);
  string        name;
  int           seed;
  oc_demod_test test;

  if (!$value$plusargs("TEST=%s", name)) name = "smoke";
  if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
  void'($value$plusargs("VERBOSE=%d", tb_verbosity));
  tb_test_name = name;

  case (name)
    "smoke": begin
      oc_demod_test_smoke t = new(env);
      test = t;
    end
    "qpsk_random": begin
      oc_demod_test_qpsk_random t = new(env);
      test = t;
    end
    "full_load": begin
      oc_demod_test_full_load t = new(env);
      test = t;
    end
    "lookup_burst": begin
      oc_demod_test_lookup_burst t = new(env);
      test = t;
    end
    "reset": begin
      oc_demod_test_reset t = new(env);
      test = t;
    end
    "reset_ready": begin
      oc_demod_test_reset_ready t = new(env);
      test = t;
    end
    "first_access": begin
      oc_demod_test_first_access t = new(env);
      test = t;
    end
    "registers": begin
      oc_demod_test_registers t = new(env);
      test = t;
    end
    "late": begin
      oc_demod_test_late t = new(env);
      test = t;
    end
    "gap": begin
      oc_demod_test_gap t = new(env);
      test = t;
    end
    "gap_start": begin
      oc_demod_test_gap_start t = new(env);
      test = t;
    end
    "silent": begin
      oc_demod_test_silent t = new(env);
      test = t;
    end
    "bad_beats": begin
      oc_demod_test_bad_beats t = new(env);
      test = t;
    end
    "list_rules": begin
      oc_demod_test_list_rules t = new(env);
      test = t;
    end
    "list_hold": begin
      oc_demod_test_list_hold t = new(env);
      test = t;
    end
    "output_drop": begin
      oc_demod_test_output_drop t = new(env);
      test = t;
    end
    "window_write": begin
      oc_demod_test_window_write t = new(env);
      test = t;
    end
    "epochs": begin
      oc_demod_test_epochs t = new(env);
      test = t;
    end
    "sf_wrap": begin
      oc_demod_test_sf_wrap t = new(env);
      test = t;
    end
    "psk8_random": begin
      oc_demod_test_psk8_random t = new(env);
      test = t;
    end
    "apsk16_random": begin
      oc_demod_test_apsk16_random t = new(env);
      test = t;
    end
    "detect": begin
      oc_demod_test_detect t = new(env);
      test = t;
    end
    "false_detect": begin
      oc_demod_test_false_detect t = new(env);
      test = t;
    end
    "estimation": begin
      oc_demod_test_estimation t = new(env);
      test = t;
    end
    "esn0_sweep": begin
      oc_demod_test_esn0_sweep t = new(env);
      test = t;
    end
    "ber_qpsk", "ber_8psk", "ber_16apsk": begin
      oc_demod_test_ber t = new(env, name == "ber_qpsk" ? 0 : name == "ber_8psk" ? 1 : 2);
      test = t;
    end
    "worst_mix_a": begin
      oc_demod_test_worst_mix t = new(env, "a", '{11, 0, 0, 0, 0, 53});
      test = t;
    end
    "worst_mix_b": begin
      oc_demod_test_worst_mix t = new(env, "b", '{0, 0, 51, 0, 0, 1});
      test = t;
    end
    "irq_race": begin
      oc_demod_test_irq_race t = new(env);
      test = t;
    end
    "channel": begin
      oc_demod_test_channel t = new(env);
      test = t;
    end
    "list_lead": begin
      oc_demod_test_list_lead t = new(env);
      test = t;
    end
    "output_stall": begin
      oc_demod_test_output_stall t = new(env);
      test = t;
    end
    "epoch_steps": begin
      oc_demod_test_epoch_steps t = new(env);
      test = t;
    end
    "missed": begin
      oc_demod_test_missed t = new(env);
      test = t;
    end
    "overrun": begin
      oc_demod_test_overrun t = new(env);
      test = t;
    end
    "fast_input": begin
      oc_demod_test_fast_input t = new(env);
      test = t;
    end
    "register_words": begin
      oc_demod_test_register_words t = new(env);
      test = t;
    end
    "zero_samples": begin
      oc_demod_test_zero_samples t = new(env);
      test = t;
    end
    "uw_mismatch": begin
      oc_demod_test_uw_mismatch t = new(env);
      test = t;
    end
    "silent_close": begin
      oc_demod_test_silent_close t = new(env);
      test = t;
    end
    "report_drop": begin
      oc_demod_test_report_drop t = new(env);
      test = t;
    end
    "epoch_unserved": begin
      oc_demod_test_epoch_unserved t = new(env);
      test = t;
    end
    "timing_edge": begin
      oc_demod_test_timing_edge t = new(env);
      test = t;
    end
    "held_start": begin
      oc_demod_test_held_start t = new(env);
      test = t;
    end
    "cut_busy": begin
      oc_demod_test_cut_busy t = new(env);
      test = t;
    end
    "cut_sweep": begin
      oc_demod_test_cut_sweep t = new(env);
      test = t;
    end
    "start_order": begin
      oc_demod_test_start_order t = new(env);
      test = t;
    end
    "start_late": begin
      oc_demod_test_start_late t = new(env);
      test = t;
    end
    "start_ends": begin
      oc_demod_test_start_ends t = new(env);
      test = t;
    end
    "drain_in_stall": begin
      oc_demod_test_drain_in_stall t = new(env);
      test = t;
    end
    "error_mix": begin
      oc_demod_test_error_mix t = new(env);
      test = t;
    end
    "list_counts": begin
      oc_demod_test_list_counts t = new(env);
      test = t;
    end
    "full_start": begin
      oc_demod_test_full_start t = new(env);
      test = t;
    end
    "storm", "storm_region", "storm_late", "storm_stall", "storm_sweep", "storm_reset": begin
      oc_demod_test_storm t = new(env, name);
      test = t;
    end
    "pool_reuse": begin
      oc_demod_test_pool_reuse t = new(env);
      test = t;
    end
    "pool_head_cut": begin
      oc_demod_test_pool_head_cut t = new(env);
      test = t;
    end
    "pool_late_miss": begin
      oc_demod_test_pool_late_miss t = new(env);
      test = t;
    end
    "pool_no_record": begin
      oc_demod_test_pool_no_record t = new(env);
      test = t;
    end
    "pool_meet": begin
      oc_demod_test_pool_meet t = new(env);
      test = t;
    end
    "head_end": begin
      oc_demod_test_head_end t = new(env);
      test = t;
    end
    "close_queue": begin
      oc_demod_test_close_queue t = new(env);
      test = t;
    end
    "unwritten_slot": begin
      oc_demod_test_unwritten_slot t = new(env);
      test = t;
    end
    "list_tready": begin
      oc_demod_test_list_tready t = new(env);
      test = t;
    end
    "rate_grid": begin
      oc_demod_test_rate_grid t = new(env);
      test = t;
    end
    "rate_miss": begin
      oc_demod_test_rate_miss t = new(env);
      test = t;
    end
    "table_pairs": begin
      oc_demod_test_table_pairs t = new(env);
      test = t;
    end
    "table_close": begin
      oc_demod_test_table_close t = new(env);
      test = t;
    end
    "table_reuse": begin
      oc_demod_test_table_reuse t = new(env);
      test = t;
    end
    "table_small": begin
      oc_demod_test_table_small t = new(env);
      test = t;
    end
    "table_reset": begin
      oc_demod_test_table_reset t = new(env);
      test = t;
    end
    "jitter_pairs": begin
      oc_demod_test_jitter_pairs t = new(env);
      test = t;
    end
    "jitter_fast": begin
      oc_demod_test_jitter_fast t = new(env);
      test = t;
    end
    "jitter_mix": begin
      oc_demod_test_jitter_mix t = new(env);
      test = t;
    end
    "review4_repeat": begin
      oc_demod_test_review4_repeat t = new(env);
      test = t;
    end
    "review4_late_pair": begin
      oc_demod_test_review4_late_pair t = new(env);
      test = t;
    end
    "review4_partner": begin
      oc_demod_test_review4_partner t = new(env);
      test = t;
    end
    "review4_collide": begin
      oc_demod_test_review4_collide t = new(env);
      test = t;
    end
    default: begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test");
    end
  endcase
  test.run();
  if (env.errors() != 0) $fatal(1, "%0d errors", env.errors());
endtask
