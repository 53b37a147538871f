# =============================================================================
# oc_demod_out.sby : output group and reservation proofs at reduced sizes
# =============================================================================
# groups and llrs are unbounded proofs by k-induction on two carriers. groups
# holds an eight-beat queue, so that groups of both carriers can be queued at
# once. llrs adds the trailer's LLR count on a four-beat queue, since its
# induction does not finish in minutes on eight beats. cover searches to a
# bounded depth for the cover points at the groups sizes.

[tasks]
groups
llrs
cover

[options]
groups: mode prove
groups: depth 4
llrs: mode prove
llrs: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
groups: read_slang -G NumCarriers=2 -G QueueDepth=8 -G ReportQueueDepth=2 oc_demod_pkg.sv oc_demod_stream_if.sv oc_demod_side_if.sv oc_demod_event_if.sv oc_demod_ref_if.sv oc_fifo.sv oc_ram_1r1w.sv oc_demod_out.sv oc_demod_out_fv.sv --top oc_demod_out_fv
llrs: read_slang -D OC_FV_LLRS -G NumCarriers=2 -G QueueDepth=4 -G ReportQueueDepth=2 oc_demod_pkg.sv oc_demod_stream_if.sv oc_demod_side_if.sv oc_demod_event_if.sv oc_demod_ref_if.sv oc_fifo.sv oc_ram_1r1w.sv oc_demod_out.sv oc_demod_out_fv.sv --top oc_demod_out_fv
cover: read_slang -G NumCarriers=2 -G QueueDepth=8 -G ReportQueueDepth=2 oc_demod_pkg.sv oc_demod_stream_if.sv oc_demod_side_if.sv oc_demod_event_if.sv oc_demod_ref_if.sv oc_fifo.sv oc_ram_1r1w.sv oc_demod_out.sv oc_demod_out_fv.sv --top oc_demod_out_fv
prep -top oc_demod_out_fv

[files]
../rtl/demod/oc_demod_pkg.sv
../rtl/demod/oc_demod_stream_if.sv
../rtl/demod/oc_demod_side_if.sv
../rtl/demod/oc_demod_event_if.sv
../rtl/demod/oc_demod_ref_if.sv
../rtl/oc_fifo.sv
../rtl/oc_ram_1r1w.sv
../rtl/demod/oc_demod_out.sv
oc_demod_out_fv.sv
