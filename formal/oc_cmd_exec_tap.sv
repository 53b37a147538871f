// =============================================================================
// oc_cmd_exec_tap.sv : executor state taps for the proofs
// =============================================================================

// The executor's state names are local to it, so the comparisons are made in
// its own scope by the bind below.
module oc_cmd_exec_tap (
    input logic checking,
    input logic applying,
    input logic dividing,
    input logic divide_wait,
    input logic term_wait,
    input logic term_request,
    input logic term_response,
    input logic phase_drain,
    input logic phase_compare,
    input logic phase_swap
);
endmodule

bind oc_cmd_exec oc_cmd_exec_tap u_fv_tap (
    .checking     (state == ExCheck),
    .applying     (state == ExApply),
    .dividing     (state == ExDivide),
    .divide_wait  (state == ExDivideWait),
    .term_wait    (state == ExTermWait),
    .term_request (state == ExTermReq),
    .term_response(state == ExTermRsp),
    .phase_drain  (phase == PhDrain),
    .phase_compare(phase == PhCompare),
    .phase_swap   (phase == PhSwap)
);
