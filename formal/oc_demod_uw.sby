# =============================================================================
# oc_demod_uw.sby : UW engine search result spacing
# =============================================================================
# spacing is an unbounded proof by k-induction on the whole engine at full
# size. cover searches to a bounded depth for two results at the closest
# spacing. It writes no VCD, since reading the trace back from the solver
# takes several minutes; the witness file remains.

[tasks]
spacing
cover

[options]
spacing: mode prove
spacing: depth 12
cover: mode cover
cover: depth 90
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
spacing: read_slang oc_demod_pkg.sv oc_demod_tables_pkg.sv oc_demod_uw_pkg.sv oc_demod_cfg_if.sv oc_demod_region_if.sv oc_demod_ring_read_if.sv oc_demod_estimate_if.sv oc_fifo.sv oc_ram_1r1w.sv oc_demod_log2db.sv oc_demod_cordic.sv oc_demod_uw_div.sv oc_demod_uw_corr.sv oc_demod_uw_scan.sv oc_demod_uw_back.sv oc_demod_uw.sv oc_demod_uw_fv.sv --top oc_demod_uw_fv
cover: read_slang -D OC_FV_COVER oc_demod_pkg.sv oc_demod_tables_pkg.sv oc_demod_uw_pkg.sv oc_demod_cfg_if.sv oc_demod_region_if.sv oc_demod_ring_read_if.sv oc_demod_estimate_if.sv oc_fifo.sv oc_ram_1r1w.sv oc_demod_log2db.sv oc_demod_cordic.sv oc_demod_uw_div.sv oc_demod_uw_corr.sv oc_demod_uw_scan.sv oc_demod_uw_back.sv oc_demod_uw.sv oc_demod_uw_fv.sv --top oc_demod_uw_fv
prep -top oc_demod_uw_fv
# Only the control bits of the wide pipeline registers stay in the model
splitcells
opt_clean

[files]
../rtl/demod/oc_demod_pkg.sv
../rtl/demod/oc_demod_tables_pkg.sv
../rtl/demod/oc_demod_uw_pkg.sv
../rtl/demod/oc_demod_cfg_if.sv
../rtl/demod/oc_demod_region_if.sv
../rtl/demod/oc_demod_ring_read_if.sv
../rtl/demod/oc_demod_estimate_if.sv
../rtl/oc_fifo.sv
../rtl/oc_ram_1r1w.sv
../rtl/demod/oc_demod_log2db.sv
../rtl/demod/oc_demod_cordic.sv
../rtl/demod/oc_demod_uw_div.sv
../rtl/demod/oc_demod_uw_corr.sv
../rtl/demod/oc_demod_uw_scan.sv
../rtl/demod/oc_demod_uw_back.sv
../rtl/demod/oc_demod_uw.sv
oc_demod_uw_fv.sv
