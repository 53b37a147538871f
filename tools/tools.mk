# =============================================================================
# tools.mk : tool commands of the flow
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# Name accepted in the simulator column of the test list
SIM_NAME := poppy

# Compile and run one test: file list, top, seed, build options and plusargs.
# The run exits non-zero on $error or a failed assertion.
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) $(4)

# Start a module from random two-state values: seed, module
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------
# Refuses latches, combinational loops, undriven and multiply driven nets.
# Arguments: top, sources, macro models (read as trusted, not judged).
elab_lint = gatesyn lint --top $(1) --rules chip --no-latches \
            $(addprefix --ours ,$(3)) $(2)
