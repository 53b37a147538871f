// =============================================================================
// oc_demod_tests_side.svh : bursts that leave without a window
// =============================================================================

// -----------------------------------------------------------------------------
// Unserved epoch: every burst leaves as NO_EPOCH and is counted
// -----------------------------------------------------------------------------
// Bank 0 is tagged 128 epochs after the plan's epoch, one more than it can
// serve, and bank 1 stays invalid. No window opens, so the groups come
// from the plan unit alone, and the counters check their trailers.
class oc_demod_test_epoch_unserved extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[3]  = 0;
    env.plan.class_of[17] = 1;
    env.plan.span_slots   = 2;
    env.plan.epoch        = 4;
    env.channel.set_level(3, 15.0);
    env.channel.set_level(17, 15.0);
    superframes = 2;
  endfunction

  virtual task configure();
    super.configure();
    env.write(RegBank0Epoch, 32'h8000_0000 | ((env.plan.epoch + 128) % 256));
  endtask

  virtual function void check();
    expect_all(StatusNoEpoch);
  endfunction

endclass
