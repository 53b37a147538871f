# =============================================================================
# M34.sby : UW back end against mutant M34 under the result spacing
# =============================================================================
# metric proves by k-induction that both copies read the same metric, with
# the same valids, whenever the metric is taken. outputs compares the whole
# estimate. It was stopped undecided after 12 minutes, with its base case at
# step 20, so the mutant's proof names the other three tasks. unspaced drops
# the spacing assumption and must find the difference, and cover reaches a
# metric read and an estimate.

[tasks]
metric
outputs
unspaced
cover

[options]
metric: mode prove
metric: depth 12
outputs: mode prove
outputs: depth 36
unspaced: mode bmc
unspaced: depth 12
unspaced: expect fail
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
metric: read_slang -D OC_MITER_METRIC --no-proc oc_demod_pkg.sv oc_demod_tables_pkg.sv oc_demod_uw_pkg.sv oc_demod_log2db.sv oc_demod_cordic.sv oc_demod_uw_div.sv oc_fifo.sv oc_demod_uw_back.sv oc_demod_uw_back_mutant.sv oc_demod_uw_back_miter.sv --top oc_demod_uw_back_miter
outputs: read_slang --no-proc oc_demod_pkg.sv oc_demod_tables_pkg.sv oc_demod_uw_pkg.sv oc_demod_log2db.sv oc_demod_cordic.sv oc_demod_uw_div.sv oc_fifo.sv oc_demod_uw_back.sv oc_demod_uw_back_mutant.sv oc_demod_uw_back_miter.sv --top oc_demod_uw_back_miter
unspaced: read_slang -D OC_MITER_METRIC -D OC_MITER_UNSPACED --no-proc oc_demod_pkg.sv oc_demod_tables_pkg.sv oc_demod_uw_pkg.sv oc_demod_log2db.sv oc_demod_cordic.sv oc_demod_uw_div.sv oc_fifo.sv oc_demod_uw_back.sv oc_demod_uw_back_mutant.sv oc_demod_uw_back_miter.sv --top oc_demod_uw_back_miter
cover: read_slang -D OC_MITER_COVER --no-proc oc_demod_pkg.sv oc_demod_tables_pkg.sv oc_demod_uw_pkg.sv oc_demod_log2db.sv oc_demod_cordic.sv oc_demod_uw_div.sv oc_fifo.sv oc_demod_uw_back.sv oc_demod_uw_back_mutant.sv oc_demod_uw_back_miter.sv --top oc_demod_uw_back_miter
# The case tables stay logic: as ROMs their contents would be free state in
# the induction step.
proc -norom
prep -top oc_demod_uw_back_miter

[files]
rtl/demod/oc_demod_pkg.sv
rtl/demod/oc_demod_tables_pkg.sv
rtl/demod/oc_demod_uw_pkg.sv
rtl/demod/oc_demod_log2db.sv
rtl/demod/oc_demod_cordic.sv
rtl/demod/oc_demod_uw_div.sv
rtl/oc_fifo.sv
rtl/demod/oc_demod_uw_back.sv
dv/demod/mutants/proofs/oc_demod_uw_back_miter.sv
