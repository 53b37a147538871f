# =============================================================================
# Makefile : lint, elaboration and regression
# =============================================================================

include tools/tools.mk

BUILD ?= build/make
TB_TOP ?= tb_top
TB_LIST := dv/tb/tb.f
TEST_LIST := dv/tests/list.txt
UNIT_LIST := dv/tests/unit.txt
BUILD_LOG := $(BUILD)/log

$(shell mkdir -p $(BUILD_LOG))

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
read_list = $(shell sed -e 's/\#.*//' $(1))

RTL_LIST ?= rtl/oc_top.f
RTL := $(call read_list,$(RTL_LIST))
MODELS := $(call read_list,dv/macros.f)
CHECKERS := $(call read_list,dv/checkers.f)

VERILATOR_LINT := verilator --lint-only -Wall --top-module oc_top lint/verilator.vlt
SLANG_LINT := slang --top oc_top --error-limit=50

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
.PHONY: all lint elab test mutants clean lint-btp elab-btp test-btp

all: lint elab test

lint: lint-btp lint-demod

elab: elab-btp elab-demod

test: test-btp test-demod

lint-btp:
	$(VERILATOR_LINT) $(RTL)
	$(VERILATOR_LINT) -DOC_MACROS $(MODELS) $(RTL)
	$(SLANG_LINT) $(RTL)
	$(SLANG_LINT) -DOC_MACROS $(MODELS) $(RTL)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab-btp:
	$(call elab_lint,oc_top,$(RTL),$(MODELS)) > $(BUILD_LOG)/elab.log 2>&1 \
	  || { cat $(BUILD_LOG)/elab.log; exit 1; }
	$(call elab_lint,oc_top,-DOC_MACROS $(RTL),$(MODELS)) > $(BUILD_LOG)/elab_macros.log 2>&1 \
	  || { cat $(BUILD_LOG)/elab_macros.log; exit 1; }

# -----------------------------------------------------------------------------
# Regression
# -----------------------------------------------------------------------------
# dv/tests/run.sh reads both lists and runs every line side by side, JOBS at a
# time. The test name reaches the testbench as +TEST=NAME.
JOBS ?= $(shell nproc)
verilator_build = verilator --binary --timing --assert -Wno-fatal -Wno-lint \
                  -Wno-style --x-assign unique --x-initial unique \
                  --top-module $(1) -j 2
VERILATOR_BUILD := $(call verilator_build,$(TB_TOP))

$(BUILD)/sim.f: $(RTL_LIST) dv/macros.f dv/checkers.f $(wildcard $(TB_LIST))
	@mkdir -p $(@D)
	@printf '%s\n' $(RTL) $(MODELS) $(CHECKERS) "-f $(TB_LIST)" > $@

test-btp: $(BUILD)/sim.f
	@BUILD=$(BUILD) JOBS=$(JOBS) TB_TOP=$(TB_TOP) TEST_LIST=$(TEST_LIST) UNIT_LIST=$(UNIT_LIST) \
	  SIM_NAME=$(SIM_NAME) VERILATOR_BUILD='$(VERILATOR_BUILD)' \
	  TEST_SIM='$(call sim_run,{list},{top},{seed},{args})' \
	  TEST_RANDOM_INIT='$(call sim_random_init,{seed},oc_top)' \
	  dv/tests/run.sh

clean:
	rm -rf $(BUILD) $(DEMOD_BUILD)

# -----------------------------------------------------------------------------
# Burst demodulator
# -----------------------------------------------------------------------------
# The same lint, elaboration and regression steps on oc_demod_top, with their
# own build folder and lists. Each fails when the design's file list is
# missing, since a check that cannot run is not a pass.
DEMOD_RTL_LIST   := rtl/demod/oc_demod_top.f
DEMOD_BUILD      := build/demod
DEMOD_TB_TOP     := tb_demod_top
DEMOD_TB_LIST    := dv/demod/tb/tb.f
DEMOD_CHECKERS   := dv/demod/checkers.f
DEMOD_TEST_LIST  := dv/demod/tests/list.txt
DEMOD_UNIT_LIST  := dv/demod/tests/unit.txt
DEMOD_RTL         = $(if $(wildcard $(DEMOD_RTL_LIST)),$(call read_list,$(DEMOD_RTL_LIST)))
DEMOD_LINT       := verilator --lint-only -Wall --top-module oc_demod_top lint/verilator.vlt
DEMOD_SLANG      := slang --top oc_demod_top --error-limit=50
DEMOD_NEEDS_RTL   = @[ -f $(DEMOD_RTL_LIST) ] || \
                    { echo "$@: FAILED, no $(DEMOD_RTL_LIST)"; exit 1; }

.PHONY: lint-demod elab-demod test-demod

lint-demod:
	$(DEMOD_NEEDS_RTL)
	$(DEMOD_LINT) $(DEMOD_RTL)
	$(DEMOD_LINT) -DOC_MACROS $(MODELS) $(DEMOD_RTL)
	$(DEMOD_SLANG) $(DEMOD_RTL)
	$(DEMOD_SLANG) -DOC_MACROS $(MODELS) $(DEMOD_RTL)

elab-demod:
	$(DEMOD_NEEDS_RTL)
	@mkdir -p $(DEMOD_BUILD)/log
	$(call elab_lint,oc_demod_top,$(DEMOD_RTL),$(MODELS)) > $(DEMOD_BUILD)/log/elab.log 2>&1 \
	  || { cat $(DEMOD_BUILD)/log/elab.log; exit 1; }
	$(call elab_lint,oc_demod_top,-DOC_MACROS $(DEMOD_RTL),$(MODELS)) \
	  > $(DEMOD_BUILD)/log/elab_macros.log 2>&1 || { cat $(DEMOD_BUILD)/log/elab_macros.log; exit 1; }

$(DEMOD_BUILD)/sim.f: $(wildcard $(DEMOD_RTL_LIST)) dv/macros.f $(DEMOD_CHECKERS) $(DEMOD_TB_LIST)
	$(DEMOD_NEEDS_RTL)
	@mkdir -p $(@D)
	@printf '%s\n' $(DEMOD_RTL) $(MODELS) $(call read_list,$(DEMOD_CHECKERS)) "-f $(DEMOD_TB_LIST)" > $@

test-demod: $(DEMOD_BUILD)/sim.f
	@BUILD=$(DEMOD_BUILD) JOBS=$(JOBS) TB_TOP=$(DEMOD_TB_TOP) TEST_LIST=$(DEMOD_TEST_LIST) \
	  UNIT_LIST=$(DEMOD_UNIT_LIST) SIM_NAME=$(SIM_NAME) \
	  VERILATOR_BUILD='$(call verilator_build,$(DEMOD_TB_TOP))' \
	  TEST_SIM='$(call sim_run,{list},{top},{seed},{args})' \
	  TEST_RANDOM_INIT='$(call sim_random_init,{seed},oc_demod_top)' \
	  dv/tests/run.sh

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Each block is measured alone. Every line of its test list is run in
# Verilator from one coverage build per set of build options, except the lines
# marked --no-coverage (long target measurements whose code the other lines
# reach), and lines that name the same test, seed, plusargs and options run
# once. A line of the other simulator that fails in Verilator is left out of
# the figures and named in the output. make coverage measures both blocks and
# fails if either fails.
COV_BUILD := build/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_JOBS := $(JOBS)
COV_MINIMUM := 90

# Report of one block: name, RTL list, exclusions, cover file and DUT scope
cov_report = python3 dv/coverage/report.py --block $(1) --rtl $(2) --exclusions $(3) \
             --cover-file $(4) --scope $(5) --minimum $(COV_MINIMUM) --out $(COV_OUT)

# Settings of each block
coverage-btp: COV_OUT     := $(COV_BUILD)/btp
coverage-btp: COV_TOP     := $(TB_TOP)
coverage-btp: COV_LIST    := $(TEST_LIST)
coverage-btp: COV_SOURCES  = $(RTL) $(MODELS) $(CHECKERS) "-f $(TB_LIST)"
coverage-btp: COV_NEEDS   :=
coverage-btp: COV_REPORT   = $(call cov_report,scheduler,$(RTL_LIST),dv/coverage/exclusions.txt,\
                             dv/checkers/oc_cover.sv,$(TB_TOP).u_dut)

coverage-demod: COV_OUT     := $(COV_BUILD)/demod
coverage-demod: COV_TOP     := $(DEMOD_TB_TOP)
coverage-demod: COV_LIST    := $(DEMOD_TEST_LIST)
coverage-demod: COV_SOURCES  = $(DEMOD_RTL) $(MODELS) $(call read_list,$(DEMOD_CHECKERS)) \
                               "-f $(DEMOD_TB_LIST)"
coverage-demod: COV_NEEDS    = $(DEMOD_NEEDS_RTL)
coverage-demod: COV_REPORT   = $(call cov_report,demodulator,$(DEMOD_RTL_LIST),\
                               dv/demod/coverage/exclusions.txt,dv/demod/checkers/oc_demod_cover.sv,\
                               $(DEMOD_TB_TOP).u_dut)

# One run from its line in runs.txt: name, build folder, test, seed, the
# simulator columns of its lines, whether its failure fails the block (a
# Verilator line not marked as a known issue) and plusargs
COV_RUN = run=$$1; dir=$$2; name=$$3; seed=$$4; columns=$$5; strict=$$6; shift 6; \
  log=$(COV_OUT)/log/$$run.log; \
  if [ -x $$dir/V$(COV_TOP) ] && $$dir/V$(COV_TOP) +TEST=$$name +verilator+seed+$$seed \
       +verilator+rand+reset+2 "$$@" +verilator+coverage+file+$(COV_OUT)/runs/$$run.dat \
       < /dev/null > $$log 2>&1; then \
    echo "counted $$name $$seed ($$columns)"; \
  else \
    rm -f $(COV_OUT)/runs/$$run.dat; \
    if [ $$strict -eq 1 ]; then \
      touch $(COV_OUT)/log/$$run.fail; echo "FAIL $$name $$seed ($$log)"; \
    else echo "not counted $$name $$seed ($$columns), fails in Verilator ($$log)"; fi; \
  fi

# Lines of lines.txt with the same build folder, test, seed and plusargs merge
# into one run of runs.txt
COV_MERGE = { key = $$2 " " $$3 " " $$4; for (i = 7; i <= NF; i++) key = key " " $$i; \
    if (!(key in first)) { first[key] = $$0; columns[key] = $$5; order[++count] = key } \
    else if (index("+" columns[key] "+", "+" $$5 "+") == 0) columns[key] = columns[key] "+" $$5; \
    if ($$5 == "verilator" && $$6 == 0) strict[key] = 1 } \
  END { for (n = 1; n <= count; n++) { key = order[n]; fields = split(first[key], word, " "); \
      line = word[1] " " word[2] " " word[3] " " word[4] " " columns[key] " " (strict[key] ? 1 : 0); \
      for (i = 7; i <= fields; i++) line = line " " word[i]; print line } }

.PHONY: coverage coverage-btp coverage-demod

coverage:
	@status=0; \
	$(MAKE) --no-print-directory coverage-btp || status=1; \
	$(MAKE) --no-print-directory coverage-demod || status=1; \
	echo "coverage of each block"; \
	for block in btp demod; do \
	  cat $(COV_BUILD)/$$block/verdict.txt 2> /dev/null || echo "$$block: FAILED, no report"; \
	done; \
	exit $$status

coverage-btp coverage-demod:
	$(COV_NEEDS)
	@rm -rf $(COV_OUT); mkdir -p $(COV_OUT)/runs $(COV_OUT)/log
	@printf '%s\n' $(COV_SOURCES) > $(COV_OUT)/sim.f
	@start=$$(date +%s); status=0; built=" "; index=0; \
	: > $(COV_OUT)/lines.txt; \
	while read -r name simulator seed words; do \
	  case "$$name" in ""|\#*) continue ;; esac; \
	  plusargs=""; options=""; known=0; skip=0; \
	  for word in $$words; do \
	    case "$$word" in \
	      +*) plusargs="$$plusargs $$word" ;; \
	      -D*|-G*) options="$$options $$word" ;; \
	      --known-issue) known=1 ;; \
	      --no-coverage) skip=1 ;; \
	    esac; \
	  done; \
	  index=$$((index + 1)); \
	  if [ $$skip -eq 1 ]; then \
	    echo "not run $$name $$seed ($$simulator), marked --no-coverage"; continue; \
	  fi; \
	  dir=$(COV_OUT)/build_$$(echo "$$options" | cksum | cut -d' ' -f1); \
	  case "$$built" in *" $$dir "*) ;; \
	    *) built="$$built$$dir "; \
	       $(call verilator_build,$(COV_TOP)) $(COV_FLAGS) -f $(COV_OUT)/sim.f $$options -Mdir $$dir \
	         < /dev/null > $$dir.log 2>&1 || echo "coverage: build failed, see $$dir.log" ;; \
	  esac; \
	  echo "$$(printf '%02d' $$index)_$${name}_$$seed $$dir $$name $$seed $$simulator" \
	    "$$known$$plusargs" >> $(COV_OUT)/lines.txt; \
	done < $(COV_LIST); \
	awk '$(COV_MERGE)' $(COV_OUT)/lines.txt > $(COV_OUT)/runs.txt; \
	xargs -P $(COV_JOBS) -L 1 sh -c '$(COV_RUN)' run < $(COV_OUT)/runs.txt; \
	! ls $(COV_OUT)/log/*.fail > /dev/null 2>&1 || status=1; \
	verilator_coverage --write $(COV_OUT)/merged.dat $(COV_OUT)/runs/*.dat \
	  > $(COV_OUT)/log/merge.log 2>&1 || { cat $(COV_OUT)/log/merge.log; exit 1; }; \
	verilator_coverage --annotate $(COV_OUT)/annotated --annotate-min 1 $(COV_OUT)/merged.dat \
	  > $(COV_OUT)/log/annotate.log 2>&1 || { cat $(COV_OUT)/log/annotate.log; exit 1; }; \
	$(COV_REPORT) --merged $(COV_OUT)/merged.dat --runs $(COV_OUT)/runs \
	  --failed-runs $$(ls $(COV_OUT)/log/*.fail 2> /dev/null | wc -l) || status=1; \
	echo "coverage took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Each entry is a proof file in formal/ and one of its tasks. A prove task is
# unbounded, by k-induction, and a cover task must reach every cover point
# within its depth. A task that is undecided or does not finish fails.
FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := oc_cmd:safety oc_cmd:bound oc_cmd:cover \
                 oc_place:grid oc_place:groups oc_place:cover \
                 oc_demod_out:groups oc_demod_out:llrs oc_demod_out:cover \
                 oc_demod_ring:order oc_demod_ring:cover \
                 oc_demod_region_queue:order oc_demod_region_queue:cover \
                 oc_demod_uw:spacing oc_demod_uw:cover

.PHONY: formal

formal:
	@FORMAL_BUILD=$(FORMAL_BUILD) JOBS=$(JOBS) formal/run.sh $(FORMAL_PROOFS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# ASAP7 slow corner with RVT cells. The macro libraries come last because they
# are in nanoseconds and the first library sets the time unit.
SYNTH_BUILD := build/synth
SYNTH_SDC := syn/constraints.sdc
SYNTH_UNITS := oc_cmd oc_term oc_mcs oc_alloc oc_place oc_seq oc_out
SYNTH_DEFINES := OC_MACROS
SYNTH_PARAMS := Terminals=8192
SYNTH_MACROS := $(basename $(notdir $(MODELS)))

ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_CELLS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
               SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS := $(ASAP7_CELLS:%=$(ASAP7)/lib/NLDM/asap7sc7p5t_%) \
              $(SYNTH_MACROS:%=$(ASAP7)/lib/NLDM/%.lib)
SYNTH_LEFS := $(ASAP7)/lef/asap7_tech_1x_201209.lef \
              $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
              $(SYNTH_MACROS:%=$(ASAP7)/lef/%.lef)

.PHONY: synth

synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_BUILD)
	@start=$$(date +%s); \
	$(call synth_run,oc_top,$(RTL_LIST),$(SYNTH_SDC),$(SYNTH_BUILD),$(SYNTH_LIBS),\
	  $(SYNTH_LEFS),$(SYNTH_UNITS),$(SYNTH_DEFINES),$(SYNTH_PARAMS),rst_n); \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	@cat $(SYNTH_BUILD)/summary.txt
	@$(call synth_check,$(SYNTH_BUILD),oc_top)

# The demodulator is synthesized whole at full size with its units kept.
DEMOD_SYNTH_BUILD := build/synth-demod
DEMOD_SYNTH_SDC   := syn/constraints_demod.sdc
DEMOD_SYNTH_UNITS := oc_demod_regs oc_demod_plan oc_demod_ingest oc_demod_ring \
                     oc_demod_uw oc_demod_track oc_demod_demap oc_demod_out

.PHONY: synth-demod

synth-demod:
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(DEMOD_SYNTH_BUILD)
	@start=$$(date +%s); \
	$(call synth_run,oc_demod_top,$(DEMOD_RTL_LIST),$(DEMOD_SYNTH_SDC),$(DEMOD_SYNTH_BUILD),$(SYNTH_LIBS),\
	  $(SYNTH_LEFS),$(DEMOD_SYNTH_UNITS),$(SYNTH_DEFINES),,rst_n); \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	@cat $(DEMOD_SYNTH_BUILD)/summary.txt
	@$(call synth_check,$(DEMOD_SYNTH_BUILD),oc_demod_top)

# Each unit is also synthesized alone, as the layout and the equivalence check
# take it. A unit alone has nothing outside it, so no constant or logic crosses
# its ports, and the inner stages that it writes are small enough to guide the
# check of that unit. Those of a synthesis of the whole top are too large for
# the check of one unit, which then has no hints.
UNIT_SYNTH := build/pnr/synth

unit_netlist = $(UNIT_SYNTH)/$(1)/$(1).v
unit_stages  = $(UNIT_SYNTH)/$(1)/stages

define unit_synth
$(call unit_netlist,$(1)): $(RTL) $(RTL_LIST) $(SYNTH_SDC)
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@rm -rf $$(@D); mkdir -p $$(@D)
	@start=$$$$(date +%s); \
	$$(call synth_run,$(1),$(RTL_LIST),$(SYNTH_SDC),$$(@D),$(SYNTH_LIBS),\
	  $(SYNTH_LEFS),,$(SYNTH_DEFINES),,rst_n,$(call unit_stages,$(1))); \
	echo "$(1): synthesis took $$$$(( $$$$(date +%s) - start )) s"; \
	grep -E '^(Cells|Registers|Worst slack, layout)' $$(@D)/summary.txt | sed 's/^/  /'
	@($$(call synth_check,$$(@D),$(1))) || { rm -f $$@; exit 1; }
endef
$(foreach unit,$(SYNTH_UNITS),$(eval $(call unit_synth,$(unit))))

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# Each unit's netlist is proved against its RTL, with the macros compared at
# their pins and the inner stages of the unit's own synthesis as hints.
# LEC_FROM picks the netlists: pnr takes the routed ones of make pnr, synth
# those of the unit synthesis that the layout starts from. LEC_NETLIST_<unit>
# and LEC_HINTS_<unit> override one unit.
LEC_BUILD := build/lec
LEC_UNITS := $(SYNTH_UNITS)
LEC_FROM  ?= pnr

lec_pnr_netlist   = build/pnr/$(1)/results/asap7/$(1)/base/6_final.v
lec_pnr_hints     = $(call unit_stages,$(1))
lec_synth_netlist = $(call unit_netlist,$(1))
lec_synth_hints   = $(call unit_stages,$(1))

$(foreach unit,$(LEC_UNITS),$(eval LEC_NETLIST_$(unit) ?= $$(call lec_$$(LEC_FROM)_netlist,$(unit))))
$(foreach unit,$(LEC_UNITS),$(eval LEC_HINTS_$(unit) ?= $$(call lec_$$(LEC_FROM)_hints,$(unit))))

.PHONY: lec lec-synth

lec-synth: $(foreach unit,$(LEC_UNITS),$(call unit_netlist,$(unit)))

lec: $(if $(filter synth,$(LEC_FROM)),lec-synth)
	@[ -n "$(FLOW_HOME)" ] || { echo "lec: FLOW_HOME is not set"; exit 1; }
	@proved=0; \
	for entry in $(foreach unit,$(LEC_UNITS),$(unit):$(LEC_NETLIST_$(unit)):$(LEC_HINTS_$(unit))); do \
	  unit=$${entry%%:*}; netlist=$${entry#*:}; hints=$${netlist#*:}; netlist=$${netlist%%:*}; \
	  dir=$(LEC_BUILD)/$$unit/check; log=$$dir/eqcheck.out; \
	  rm -rf $$dir; mkdir -p $$dir/in; start=$$(date +%s); \
	  if [ ! -s "$$netlist" ]; then \
	    echo "$$unit: failed, no netlist $$netlist"; continue; fi; \
	  if ! $(call lec_ref,$$unit,$(RTL),$(SYNTH_LIBS),$(SYNTH_DEFINES),$$dir/in/ref.v) \
	       > $$dir/ref.log 2>&1; then \
	    echo "$$unit: failed, reference not written ($$dir/ref.log)"; continue; fi; \
	  if $(call lec_ref_findings,$$dir/in/ref.v.findings) > $$dir/findings.txt; then \
	    echo "$$unit: failed, findings the check does not allow ($$dir/findings.txt)"; continue; fi; \
	  cp "$$netlist" $$dir/in/net.v; \
	  hint=; \
	  if [ -n "$$hints" ]; then \
	    if [ -d "$$hints" ]; then cp -r "$$hints" $$dir/in/hints; hint=hints; \
	    else echo "$$unit: failed, no hints folder $$hints"; continue; fi; \
	  fi; \
	  $(call lec_job,$$unit,$$dir,ref.v,net.v,$(SYNTH_LIBS),$$hint); \
	  $(call lec_run,$$dir,$$log); status=$$?; \
	  verdict=$$($(call lec_verdict,$$status)); \
	  echo "$$unit: $$verdict, $$(( $$(date +%s) - start )) s ($$netlist)"; \
	  [ $$status -ne 0 ] || proved=$$((proved + 1)); \
	done; \
	echo "$$proved of $(words $(LEC_UNITS)) units proved"; \
	[ $$proved -eq $(words $(LEC_UNITS)) ]

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# The synthesized netlist runs with the platform's cell models and the macro
# models, from X. The top-level test is the smoke test at the testbench's own
# 256 terminals, on a netlist synthesized for that count: the test is written
# for it and fails at 8,192 terminals in RTL simulation as well, and a netlist
# carries no parameter. The reset check takes the full-size netlist of synth.
GLS_BUILD     := build/gls
GLS_TERMINALS ?= 256
GLS_TEST      ?= smoke
GLS_SEED      ?= 1
GLS_NETLIST   := $(GLS_BUILD)/synth/oc_top.v
GLS_RESET_NETLIST ?= $(SYNTH_BUILD)/oc_top.v
GLS_RESET_ARGS    ?= +RESET_CYCLES=16 +CHECK_CYCLES=32000
CELL_MODELS   := $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*.v)

$(GLS_NETLIST): $(RTL) $(RTL_LIST) $(SYNTH_SDC)
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(@D); mkdir -p $(@D)
	@start=$$(date +%s); \
	$(call synth_run,oc_top,$(RTL_LIST),$(SYNTH_SDC),$(@D),$(SYNTH_LIBS),\
	  $(SYNTH_LEFS),$(SYNTH_UNITS),$(SYNTH_DEFINES),Terminals=$(GLS_TERMINALS),rst_n); \
	echo "synthesis at $(GLS_TERMINALS) terminals took $$(( $$(date +%s) - start )) s"
	@($(call synth_check,$(@D),oc_top)) || { rm -f $@; exit 1; }

$(SYNTH_BUILD)/oc_top.v: $(RTL) $(RTL_LIST) $(SYNTH_SDC)
	$(MAKE) synth

.PHONY: gls gls-reset

gls: $(GLS_NETLIST)
	@[ -n "$(CELL_MODELS)" ] || { echo "gls: no cell models in $(ASAP7)/verilog/stdcell"; exit 1; }
	@printf '%s\n' rtl/oc_pkg.sv $(GLS_NETLIST) $(CELL_MODELS) $(MODELS) "-f $(TB_LIST)" \
	  > $(GLS_BUILD)/gls.f
	@start=$$(date +%s); log=$(GLS_BUILD)/$(GLS_TEST).log; \
	$(call sim_run,$(GLS_BUILD)/gls.f,$(TB_TOP),$(GLS_SEED),$(sim_netlist) -DTB_NETLIST \
	  -DTB_TERMINALS=$(GLS_TERMINALS) +TEST=$(GLS_TEST)) < /dev/null > $$log 2>&1; status=$$?; \
	time=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "^PASS $(GLS_TEST)" $$log; then \
	  echo "PASS $(GLS_TEST) on the netlist at $(GLS_TERMINALS) terminals, $$time s"; \
	else echo "FAIL $(GLS_TEST) on the netlist at $(GLS_TERMINALS) terminals, $$time s ($$log)"; \
	  exit 1; fi

gls-reset: $(GLS_RESET_NETLIST)
	@[ -n "$(CELL_MODELS)" ] || { echo "gls-reset: no cell models in $(ASAP7)/verilog/stdcell"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	@printf '%s\n' rtl/oc_pkg.sv $(GLS_RESET_NETLIST) $(CELL_MODELS) $(MODELS) dv/gls/tb_reset.sv \
	  > $(GLS_BUILD)/reset.f
	@start=$$(date +%s); log=$(GLS_BUILD)/reset.log; \
	$(call sim_run,$(GLS_BUILD)/reset.f,tb_reset,$(GLS_SEED),$(sim_netlist) $(GLS_RESET_ARGS)) \
	  < /dev/null > $$log 2>&1; status=$$?; \
	time=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "^PASS reset_x" $$log; then \
	  echo "$$(grep '^PASS reset_x' $$log), $$time s"; \
	else grep '^FAIL' $$log | head -n 20; \
	  echo "FAIL reset_x on $(GLS_RESET_NETLIST), $$time s ($$log)"; exit 1; fi

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Runs the table rows of the units listed in each block's units.txt, each on
# a copy of the sources, against the test named in its row. Both blocks share
# one pool of JOBS runs.
MUTANT_FOLDERS := dv/mutants dv/demod/mutants

mutants:
	@start=$$(date +%s); \
	JOBS=$(JOBS) MUTANT_ELAB='$(call sim_elab,{list},{top})' \
	MUTANT_SIM='$(call sim_run,{list},{top},{seed},{args})' \
	  dv/mutants/run.sh $(MUTANT_FOLDERS); status=$$?; \
	echo "mutants took $$(( $$(date +%s) - start )) s"; exit $$status

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each unit is laid out at full size with the same settings and constraints,
# from the netlist of its own synthesis. The routed netlist of unit U is
# build/pnr/U/results/asap7/U/base/6_final.v.
LAYOUT_BUILD := build/pnr
LAYOUT_CONFIG := syn/config.mk
# Largest first, so that runs in parallel end close together
LAYOUT_UNITS := oc_place oc_out oc_alloc oc_mcs oc_cmd oc_term oc_seq
LAYOUT_JOBS ?= 1
LAYOUT_CHECK := python3 syn/layout_check.py $(LAYOUT_BUILD)

.PHONY: pnr pnr-synth pnr-units $(LAYOUT_UNITS:%=pnr-%)

pnr: pnr-synth
	@$(MAKE) --no-print-directory -k -j $(LAYOUT_JOBS) pnr-units; \
	echo "layout summary"; $(LAYOUT_CHECK) $(LAYOUT_UNITS)

pnr-synth: $(foreach unit,$(LAYOUT_UNITS),$(call unit_netlist,$(unit)))

pnr-units: $(LAYOUT_UNITS:%=pnr-%)

# The macros that a unit holds are read from the instances of its netlist.
$(LAYOUT_UNITS:%=pnr-%): pnr-%:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@netlist=$(call unit_netlist,$*); \
	[ -s $$netlist ] || { echo "pnr: no netlist $$netlist, run make pnr-synth"; exit 1; }; \
	dir=$(LAYOUT_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir; cp $$netlist $$dir/$*.v; \
	macros=$$(awk '$$1 ~ /^fake(ram|regfile)[0-9a-z_]+$$/ { print $$1 }' $$dir/$*.v | sort -u | paste -s -d ' '); \
	echo "$* layout started, macros: $${macros:-none}"; \
	start=$$(date +%s); status=0; \
	$(call layout_run,$(LAYOUT_CONFIG),$(LAYOUT_BUILD)/$*,$*,$(LAYOUT_BUILD)/$*/$*.v,$$macros,$$dir/layout.log) || status=$$?; \
	echo $$status > $$dir/layout.status; \
	echo $$(( $$(date +%s) - start )) > $$dir/layout.seconds; \
	$(LAYOUT_CHECK) $*
