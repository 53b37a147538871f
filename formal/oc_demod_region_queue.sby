# =============================================================================
# oc_demod_region_queue.sby : UW region queue proofs at reduced sizes
# =============================================================================
# order is an unbounded proof by k-induction on four carriers with all eight
# class lists. cover searches to a bounded depth for the cover points, among
# them the wait bound reached exactly.

[tasks]
order
cover

[options]
order: mode prove
order: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
order: read_slang -G NumCarriers=4 oc_demod_pkg.sv oc_demod_region_queue.sv oc_demod_region_queue_fv.sv --top oc_demod_region_queue_fv
cover: read_slang -D OC_FV_COVER -G NumCarriers=4 oc_demod_pkg.sv oc_demod_region_queue.sv oc_demod_region_queue_fv.sv --top oc_demod_region_queue_fv
prep -top oc_demod_region_queue_fv

[files]
../rtl/demod/oc_demod_pkg.sv
../rtl/demod/oc_demod_region_queue.sv
oc_demod_region_queue_fv.sv
