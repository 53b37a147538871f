// =============================================================================
// oc_plan_ctrl_if.sv : plan sequencing between oc_seq and the units
// =============================================================================

interface oc_plan_ctrl_if;
  import oc_pkg::*;

  // Plan start and drain
  logic start;
  sf_t  target;
  logic bank;
  logic hold;
  logic term_drained;

  // Computation
  logic compute;
  logic scan_done;
  logic cra_done;
  logic abort;
  logic done;
  logic done_cra_only;

  // Emission
  sf_t                  current_sf;
  logic                 ready;
  logic                 ready_bank;
  logic                 ready_cra_only;
  logic [NumBanks-1:0]  bank_free;

  // Emission decisions
  logic decision_parity;
  logic decision_emitted;

  modport seq(
      output start,
      output target,
      output bank,
      output hold,
      input  term_drained,
      output compute,
      input  scan_done,
      input  cra_done,
      output abort,
      input  done,
      input  done_cra_only,
      output current_sf,
      output ready,
      output ready_bank,
      output ready_cra_only,
      input  bank_free
  );

  modport term(
      input  start,
      input  hold,
      input  current_sf,
      output term_drained
  );

  modport cmd(
      input hold,
      input done,
      input current_sf
  );

  modport alloc(
      input  compute,
      input  target,
      output scan_done,
      output cra_done,
      input  abort,
      output done,
      output done_cra_only,
      input  decision_parity,
      input  decision_emitted
  );

  modport place(
      input compute,
      input target,
      input bank,
      input abort
  );

  modport out(
      input  start,
      input  bank,
      input  current_sf,
      input  ready,
      input  ready_bank,
      input  ready_cra_only,
      output bank_free,
      output decision_parity,
      output decision_emitted
  );
endinterface
