# =============================================================================
# oc_demod_ring.sby : sample ring integrity proofs at reduced sizes
# =============================================================================
# order is an unbounded proof by k-induction on four carriers, which fill two
# bank pairs, and eight-beat rings. cover searches to a bounded depth for the
# cover points at the same sizes. It maps the memories to flops, which the
# solver searches far faster than arrays over a dozen steps.

[tasks]
order
cover

[options]
order: mode prove
order: depth 4
cover: mode cover
cover: depth 24

[engines]
order: smtbmc bitwuzla
cover: smtbmc --nomem yices

[script]
order: read_slang -G NumCarriers=4 -G Depth=8 oc_demod_pkg.sv oc_demod_ring_read_if.sv oc_ram_1r1w.sv oc_demod_ring.sv oc_demod_ring_fv.sv --top oc_demod_ring_fv
cover: read_slang -D OC_FV_COVER -G NumCarriers=4 -G Depth=8 oc_demod_pkg.sv oc_demod_ring_read_if.sv oc_ram_1r1w.sv oc_demod_ring.sv oc_demod_ring_fv.sv --top oc_demod_ring_fv
prep -top oc_demod_ring_fv

[files]
../rtl/demod/oc_demod_pkg.sv
../rtl/demod/oc_demod_ring_read_if.sv
../rtl/oc_ram_1r1w.sv
../rtl/demod/oc_demod_ring.sv
oc_demod_ring_fv.sv
