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

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYNTH_THREADS ?= $(shell nproc)

# Synthesize one top with its units kept as modules. Arguments: top, file list,
# constraints, output folder, Liberty files, LEF files, kept units, defines,
# parameters, reset inputs, and 1 to keep the units' ports as written. The
# netlist is <folder>/<top>.v, with reports and summary.txt beside it.
synth_run = gatesyn tools/synth.tcl top $(1) list $(2) sdc $(3) out $(4) \
            threads $(SYNTH_THREADS) \
            $(foreach file,$(5),lib $(file)) $(foreach file,$(6),lef $(file)) \
            $(foreach name,$(7),keep $(name)) $(foreach name,$(8),define $(name)) \
            $(foreach name,$(9),param $(name)) $(foreach name,$(10),reset $(name)) \
            $(if $(11),ports $(11)) > $(4)/synth.log 2>&1 || { tail -n 30 $(4)/synth.log; exit 1; }

# Refuse a run whose netlist is empty or holds a latch, or in which the clock
# was out of reach (FLOW-042). Such a run is built for a slower clock than the
# constraints give, so its slack figures do not hold. Arguments: output folder,
# top.
synth_check = log=$(1)/synth.log; netlist=$(1)/$(2).v; status=0; \
  if ! grep -q '\[FLOW-040\]' $$log; then \
    echo "synth: FAILED, no timing result in $$log"; status=1; fi; \
  if grep -q '\[FLOW-042\]' $$log; then \
    echo "synth: FAILED, the clock was out of reach and was relaxed"; \
    grep -E '\[FLOW-04[026]\]' $$log; status=1; fi; \
  if grep -q -E '\[SV-22[67]\]' $$log; then \
    echo "synth: FAILED, latch inferred"; \
    grep -E '\[SV-22[67]\]' $$log; status=1; fi; \
  if [ -f $$netlist ] && grep -q -E '^ *(DHL|DLL)x[0-9]+_ASAP7' $$netlist; then \
    echo "synth: FAILED, latch cells in $$netlist"; status=1; fi; \
  if [ ! -s $$netlist ] || ! grep -q -E '^ *DFF[A-Za-z0-9]*_ASAP7' $$netlist; then \
    echo "synth: FAILED, netlist $$netlist is empty or holds no register"; \
    status=1; fi; \
  exit $$status

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Compile only, to tell a mutant that does not build from one that is killed.
# Arguments: file list, top.
sim_elab = poppy elab -f $(1) --top $(2)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
LAYOUT_EXE := $(shell command -v laypnr)
NUM_CORES ?= $(shell nproc)

# One call of OpenROAD-flow-scripts with laypnr as its OpenROAD. Arguments:
# design config, work folder, top, netlist, macros, further make words.
layout_flow = MAKEFLAGS= make --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
              LAYOUT_TOP=$(3) LAYOUT_NETLIST=$(abspath $(4)) \
              LAYOUT_MACROS="$(5)" OPENROAD_EXE=$(LAYOUT_EXE) \
              NUM_CORES=$(NUM_CORES) $(6)

# Lay out one unit from its netlist to GDS. The first call copies the netlist
# in as the synthesis result. The second names that copy with -o, because the
# flow would otherwise take it as out of date and redo every stage. Arguments:
# design config, work folder, top, netlist, macros, log.
layout_run = results=$(abspath $(2))/results/asap7/$(3)/base; \
  if [ -z "$(LAYOUT_EXE)" ]; then echo "layout: laypnr is not on PATH" > $(6); false; \
  else { $(call layout_flow,$(1),$(2),$(3),$(4),$(5),synth) && \
    $(call layout_flow,$(1),$(2),$(3),$(4),$(5),-o $$results/1_2_yosys.v \
      -o $$results/1_2_yosys.sdc); } > $(6) 2>&1; fi
