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

# A netlist with the kit's cell models, without delays or timing checks. It
# starts from X, since no random start is asked for.
sim_netlist = -nospecify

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
# parameters, reset inputs and, optionally, a folder for the inner stages that
# guide the equivalence check. The netlist is <folder>/<top>.v, with reports
# and summary.txt beside it.
synth_run = gatesyn tools/synth.tcl top $(1) list $(2) sdc $(3) out $(4) \
            threads $(SYNTH_THREADS) $(if $(11),stages $(11)) \
            $(foreach file,$(5),lib $(file)) $(foreach file,$(6),lef $(file)) \
            $(foreach name,$(7),keep $(name)) $(foreach name,$(8),define $(name)) \
            $(foreach name,$(9),param $(name)) $(foreach name,$(10),reset $(name)) \
            > $(4)/synth.log 2>&1 || { tail -n 30 $(4)/synth.log; exit 1; }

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
# Equivalence
# -----------------------------------------------------------------------------
LEC_THREADS ?= 4
LEC_WALL    ?= 1800

# Reference of one top from its RTL, flat and unoptimised, with library cells
# and macros kept as boxes at their pins. Arguments: top, sources, Liberty
# files, defines, output file. The box ports go to <file>.boxes and the
# findings to <file>.findings.
lec_ref = gatesyn ref --top $(1) $(addprefix --lib ,$(3)) $(addprefix -D ,$(4)) \
          --threads $(LEC_THREADS) -o $(5) --findings $(5).findings $(2)

# Findings that the job below does not allow for, printed. The job keeps
# golden_x free, so an x of the reference (the default of a unique case) must
# hold for every value it can take and is allowed. A z, undriven net, start
# value, latch, asynchronous control or case pragma would change what is
# proved, so such a reference is refused. Argument: findings file.
lec_ref_findings = grep -E '^(z|undriven|init|latch|async|full_case|parallel_case|stop) ' $(1)

# Job for one top. The checker runs in the job's folder and reads its inputs
# from the folder in/ below it, since it refuses inputs in its own folder.
# Arguments: top, job folder, reference file name, netlist file name, Liberty
# files, hints folder name (may be empty). All names are relative to in/.
lec_job = { \
  echo "input_paths:"; \
  echo "  - ['in/$(3)', 'in/$(3).boxes']"; \
  echo "  - ['in/$(4)', 'in/$(3).boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$$(printf "'%s', " $(5) | sed 's/, $$//')]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  [ -z "$(6)" ] || echo "hints: ['in/$(6)']"; \
  echo "threads: $(LEC_THREADS)"; \
  echo "budget_wall_s: $(LEC_WALL)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"; \
  } > $(2)/job.yaml

# Run the job in its folder. Only exit 0 is a proof, 1 is a difference and 2
# no answer within the budget; 3 to 5 mean that an input or the tool itself
# was refused. Arguments: job folder, output file.
lec_run = (cd $(1) && eqcheck --config job.yaml) > $(2) 2>&1

# Verdict word for an exit code of lec_run
lec_verdict = case $(1) in 0) echo proved ;; 2) echo undecided ;; \
  1) echo "failed (difference)" ;; 3) echo "failed (netlist refused)" ;; \
  4) echo "failed (job, library or reference refused)" ;; \
  *) echo "failed (exit $(1))" ;; esac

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
