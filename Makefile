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
.PHONY: all lint elab test mutants clean

all: lint elab test

lint:
	$(VERILATOR_LINT) $(RTL)
	$(VERILATOR_LINT) -DOC_MACROS $(MODELS) $(RTL)
	$(SLANG_LINT) $(RTL)
	$(SLANG_LINT) -DOC_MACROS $(MODELS) $(RTL)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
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
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal -Wno-lint \
                   -Wno-style --x-assign unique --x-initial unique \
                   --top-module $(TB_TOP) -j 2

$(BUILD)/sim.f: $(RTL_LIST) dv/macros.f dv/checkers.f $(wildcard $(TB_LIST))
	@mkdir -p $(@D)
	@printf '%s\n' $(RTL) $(MODELS) $(CHECKERS) "-f $(TB_LIST)" > $@

test: $(BUILD)/sim.f
	@BUILD=$(BUILD) JOBS=$(JOBS) TB_TOP=$(TB_TOP) TEST_LIST=$(TEST_LIST) UNIT_LIST=$(UNIT_LIST) \
	  SIM_NAME=$(SIM_NAME) VERILATOR_BUILD='$(VERILATOR_BUILD)' \
	  TEST_SIM='$(call sim_run,{list},{top},{seed},{args})' \
	  TEST_RANDOM_INIT='$(call sim_random_init,{seed},oc_top)' \
	  dv/tests/run.sh

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Every line of the test list is run in Verilator from one coverage build per
# set of build options. A line of the other simulator that fails in Verilator
# is left out of the figures and named in the output.
COV_BUILD := build/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_JOBS := $(JOBS)
COV_MINIMUM := 90
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_REPORT := python3 dv/coverage/report.py --rtl $(RTL_LIST) --exclusions $(COV_EXCLUSIONS) \
              --cover-file dv/checkers/oc_cover.sv --scope $(TB_TOP).u_dut \
              --minimum $(COV_MINIMUM) --out $(COV_BUILD)

# One run from its line in runs.txt: name, build folder, test, seed, simulator
# column, known-issue flag and plusargs
COV_RUN = run=$$1; dir=$$2; name=$$3; seed=$$4; simulator=$$5; known=$$6; shift 6; \
  log=$(COV_BUILD)/log/$$run.log; \
  if [ -x $$dir/V$(TB_TOP) ] && $$dir/V$(TB_TOP) +TEST=$$name +verilator+seed+$$seed \
       +verilator+rand+reset+2 "$$@" +verilator+coverage+file+$(COV_BUILD)/runs/$$run.dat \
       < /dev/null > $$log 2>&1; then \
    echo "counted $$name $$seed ($$simulator line)"; \
  else \
    rm -f $(COV_BUILD)/runs/$$run.dat; \
    if [ "$$simulator" = verilator ] && [ $$known -eq 0 ]; then \
      touch $(COV_BUILD)/log/$$run.fail; echo "FAIL $$name $$seed ($$log)"; \
    else echo "not counted $$name $$seed ($$simulator line), fails in Verilator ($$log)"; fi; \
  fi

.PHONY: coverage

coverage:
	@rm -rf $(COV_BUILD); mkdir -p $(COV_BUILD)/runs $(COV_BUILD)/log
	@printf '%s\n' $(RTL) $(MODELS) $(CHECKERS) "-f $(TB_LIST)" > $(COV_BUILD)/sim.f
	@start=$$(date +%s); status=0; built=" "; index=0; \
	: > $(COV_BUILD)/runs.txt; \
	while read -r name simulator seed words; do \
	  case "$$name" in ""|\#*) continue ;; esac; \
	  plusargs=""; options=""; known=0; \
	  for word in $$words; do \
	    case "$$word" in \
	      +*) plusargs="$$plusargs $$word" ;; \
	      -D*|-G*) options="$$options $$word" ;; \
	      --known-issue) known=1 ;; \
	    esac; \
	  done; \
	  index=$$((index + 1)); \
	  dir=$(COV_BUILD)/build_$$(echo "$$options" | cksum | cut -d' ' -f1); \
	  case "$$built" in *" $$dir "*) ;; \
	    *) built="$$built$$dir "; \
	       $(VERILATOR_BUILD) $(COV_FLAGS) -f $(COV_BUILD)/sim.f $$options -Mdir $$dir \
	         < /dev/null > $$dir.log 2>&1 || echo "coverage: build failed, see $$dir.log" ;; \
	  esac; \
	  echo "$$(printf '%02d' $$index)_$${name}_$$seed $$dir $$name $$seed $$simulator" \
	    "$$known$$plusargs" >> $(COV_BUILD)/runs.txt; \
	done < $(TEST_LIST); \
	xargs -P $(COV_JOBS) -L 1 sh -c '$(COV_RUN)' run < $(COV_BUILD)/runs.txt; \
	! ls $(COV_BUILD)/log/*.fail > /dev/null 2>&1 || status=1; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/runs/*.dat \
	  > $(COV_BUILD)/log/merge.log 2>&1 || { cat $(COV_BUILD)/log/merge.log; exit 1; }; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/log/annotate.log 2>&1 || { cat $(COV_BUILD)/log/annotate.log; exit 1; }; \
	$(COV_REPORT) --merged $(COV_BUILD)/merged.dat --runs $(COV_BUILD)/runs || status=1; \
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
                 oc_place:grid oc_place:groups oc_place:cover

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

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Runs the table rows of the units listed in dv/mutants/units.txt, each on a
# copy of the sources, against the test named in its row.
mutants:
	JOBS=$(JOBS) MUTANT_ELAB='$(call sim_elab,{list},{top})' \
	MUTANT_SIM='$(call sim_run,{list},{top},{seed},{args})' \
	  dv/mutants/run.sh
