# =============================================================================
# oc_cmd.sby : bank swap proofs on the command executor
# =============================================================================
# safety and bound are unbounded proofs by k-induction. cover searches to a
# bounded depth for the cover points, among them the swap bound at one queued
# command, which shows that the bound is reached.

[tasks]
safety
bound
cover

[options]
safety: mode prove
safety: depth 12
bound: mode prove
bound: depth 12
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
safety: read_slang -G Terminals=16 oc_pkg.sv oc_fifo.sv oc_recip_div.sv oc_cmd_exec.sv oc_cmd_tables.sv oc_cmd_exec_tap.sv oc_cmd_fv.sv --top oc_cmd_fv
bound: read_slang -D OC_FV_BOUND -G Terminals=16 -G Queued=16 oc_pkg.sv oc_fifo.sv oc_recip_div.sv oc_cmd_exec.sv oc_cmd_tables.sv oc_cmd_exec_tap.sv oc_cmd_fv.sv --top oc_cmd_fv
cover: read_slang -D OC_FV_BOUND -G Terminals=16 -G Queued=1 oc_pkg.sv oc_fifo.sv oc_recip_div.sv oc_cmd_exec.sv oc_cmd_tables.sv oc_cmd_exec_tap.sv oc_cmd_fv.sv --top oc_cmd_fv
prep -top oc_cmd_fv

[files]
../rtl/oc_pkg.sv
../rtl/oc_fifo.sv
../rtl/oc_recip_div.sv
../rtl/oc_cmd_exec.sv
../rtl/oc_cmd_tables.sv
oc_cmd_exec_tap.sv
oc_cmd_fv.sv
