// =============================================================================
// lint/verilator.vlt : lint waivers
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// Shared definitions
// -----------------------------------------------------------------------------
// The package holds the whole register map and record layout, and not every
// constant has a user in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/oc_pkg.sv"

// The plan abort is part of the fixed interface and only clashes with a C++
// library name in the generated model.
lint_off -rule SYMRSVDWORD -file "*oc_plan_ctrl_if.sv" -match "*'abort'*"

// -----------------------------------------------------------------------------
// Fields read by the checkers only
// -----------------------------------------------------------------------------
// The allocator takes the tid from its own scan order and the placement
// result carries the carrier and start for the plan buffer only.
lint_off -rule UNUSEDSIGNAL -file "*oc_scan_if.sv" -match "*'dem'?164:152,145,111:40?*"
lint_off -rule UNUSEDSIGNAL -file "*oc_burst_if.sv" -match "*'rsp'?27:13?*"

// The sequencer does not act on the end of the CRA pass.
lint_off -rule UNUSEDSIGNAL -file "*oc_plan_ctrl_if.sv" -match "*'cra_done'*"

// -----------------------------------------------------------------------------
// Burst demodulator
// -----------------------------------------------------------------------------
// The package holds the whole register map and beat layout, and not every
// constant has a user in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/demod/oc_demod_pkg.sv"

// The packing functions take whole records, and not every field of a record
// goes into the beat: the header beat carries neither class nor MODCOD bank,
// and the estimate beat carries neither the detection flag nor the symbol
// pipeline's start, gain and gain shift.
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_pkg.sv" -match "*'burst'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_pkg.sv" -match "*'estimate'*"

// The skid and stage FIFOs of the output queue have room by construction,
// which the checker asserts, and the report FIFO's count has no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_out.sv" -match "*'skid_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_out.sv" -match "*'stage_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_out.sv" -match "*'report_count'*"

// Of the packing functions' own variables too, each beat holds a part.
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_pkg.sv" -match "*function variable*"

// The step decode functions take the whole step number and look at the bits
// that tell pilots from data.
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_track_pkg.sv" -match "*'step'*"

// The pilot loop needs only the angle of its vectoring CORDIC. Both log units
// of the Es/N0 path run in step, so the first one's valid bit and tag serve
// for both.
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_track_loop.sv" -match "*'angle_magnitude'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_track_loop.sv" -match "*'angle_shift'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_track_loop.sv" -match "*'noise_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demod/oc_demod_track_loop.sv" -match "*'noise_log_valid'*"
