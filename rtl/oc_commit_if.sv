// =============================================================================
// oc_commit_if.sv : commit checks and bank swap handshake
// =============================================================================

interface oc_commit_if;
  import oc_pkg::*;

  // Sequencer state for commit checks
  logic time_valid;
  sf_t  next_target;

  // Swap at plan start
  logic swap_req;
  sf_t  swap_target;
  logic swap_done;

  modport seq(
      output time_valid,
      output next_target,
      output swap_req,
      output swap_target,
      input  swap_done
  );

  modport cmd(
      input  time_valid,
      input  next_target,
      input  swap_req,
      input  swap_target,
      output swap_done
  );
endinterface
