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
    "reset": begin
      oc_demod_test_reset t = new(env);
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
    "channel": begin
      oc_demod_test_channel t = new(env);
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
    default: begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test");
    end
  endcase
  test.run();
  if (env.errors() != 0) $fatal(1, "%0d errors", env.errors());
endtask
