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
# Each line of the test list holds a name, a simulator (sim or verilator), a
# seed and further words: +plusargs for the run, -D and -G for the build, and
# --random-init to start the design from random values, which Verilator always
# does. The test name reaches the testbench as +TEST=NAME.
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal -Wno-lint \
                   -Wno-style --x-assign unique --x-initial unique \
                   --top-module $(TB_TOP) -j 2

$(BUILD)/sim.f: $(RTL_LIST) dv/macros.f dv/checkers.f $(wildcard $(TB_LIST))
	@mkdir -p $(@D)
	@printf '%s\n' $(RTL) $(MODELS) $(CHECKERS) "-f $(TB_LIST)" > $@

test: $(BUILD)/sim.f
	@pass=0; fail=0; built=" "; list=$(TEST_LIST); \
	[ -f $$list ] || { echo "test: no $$list"; list=/dev/null; }; \
	while read -r name simulator seed words; do \
	  case "$$name" in ""|\#*) continue ;; esac; \
	  plusargs=""; options=""; random_init=0; known=0; status=0; \
	  log=$(BUILD_LOG)/test_$${name}_$${simulator}_$$seed.log; \
	  for word in $$words; do \
	    case "$$word" in \
	      +*) plusargs="$$plusargs $$word" ;; \
	      -D*|-G*) options="$$options $$word" ;; \
	      --random-init) random_init=1 ;; \
	      --known-issue) known=1 ;; \
	      *) echo "unknown word $$word" > $$log; status=1 ;; \
	    esac; \
	  done; \
	  if [ $$status -ne 0 ]; then true; \
	  elif [ "$$simulator" = sim ] || [ "$$simulator" = $(SIM_NAME) ]; then \
	    [ $$random_init -eq 0 ] || options="$$options $(call sim_random_init,$$seed,oc_top)"; \
	    $(call sim_run,$(BUILD)/sim.f,$(TB_TOP),$$seed,$$options +TEST=$$name $$plusargs) \
	      < /dev/null > $$log 2>&1 || status=1; \
	  elif [ "$$simulator" = verilator ]; then \
	    dir=$(BUILD)/verilator/$$(echo "$$options" | cksum | cut -d' ' -f1); \
	    case "$$built" in *" $$dir "*) ;; \
	      *) built="$$built$$dir "; rm -rf $$dir; mkdir -p $(BUILD)/verilator; \
	         $(VERILATOR_BUILD) -f $(BUILD)/sim.f $$options -Mdir $$dir \
	           < /dev/null > $$dir.log 2>&1 || echo "see $$dir.log" ;; \
	    esac; \
	    if [ -x $$dir/V$(TB_TOP) ]; then \
	      $$dir/V$(TB_TOP) +TEST=$$name +verilator+seed+$$seed \
	        +verilator+rand+reset+2 $$plusargs < /dev/null > $$log 2>&1 || status=1; \
	    else echo "build failed, see $$dir.log" > $$log; status=1; fi; \
	  else echo "unknown simulator $$simulator" > $$log; status=1; fi; \
	  if [ $$status -eq 0 ]; then pass=$$((pass + 1)); echo "PASS $$name $$simulator $$seed"; \
	  elif [ $$known -eq 1 ]; then echo "KNOWN ISSUE $$name $$simulator $$seed ($$log)"; \
	  else fail=$$((fail + 1)); echo "FAIL $$name $$simulator $$seed ($$log)"; fi; \
	done < $$list; \
	while read -r name filelist top seed plusargs; do \
	  case "$$name" in ""|\#*) continue ;; esac; \
	  log=$(BUILD_LOG)/unit_$${name}_$$seed.log; \
	  if $(call sim_run,$$filelist,$$top,$$seed,$$plusargs) < /dev/null > $$log 2>&1; then \
	    pass=$$((pass + 1)); echo "PASS $$name unit $$seed"; \
	  else fail=$$((fail + 1)); echo "FAIL $$name unit $$seed ($$log)"; fi; \
	done < $(UNIT_LIST); \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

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
COV_JOBS := 2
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
	@rm -rf $(FORMAL_BUILD); mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; dir=$(CURDIR)/$(FORMAL_BUILD)/$${file}_$$task; \
	  start=$$(date +%s); \
	  if (cd formal && sby -f -d $$dir $$file.sby $$task) > $$dir.log 2>&1; then \
	    status=PASS; pass=$$((pass + 1)); else status=FAIL; fail=$$((fail + 1)); fi; \
	  mode=$$(sed -n 's/^mode //p' $$dir/config.sby 2>/dev/null); \
	  depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	  sizes=$$(grep -o -e '-G [A-Za-z]*=[0-9]*' $$dir/model/design.ys 2>/dev/null \
	    | sed 's/-G //' | paste -s -d ' '); \
	  case "$$mode" in \
	    prove) kind="unbounded by k-induction of depth $$depth" ;; \
	    cover) kind="bounded cover to depth $$depth" ;; \
	    *) kind="no result" ;; \
	  esac; \
	  echo "$$status $$file $$task: $$kind, $$sizes, $$(( $$(date +%s) - start )) s"; \
	  [ $$status = PASS ] || grep -E 'failed assertion|unreached|ERROR|DONE' $$dir.log | tail -n 5; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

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
	MUTANT_ELAB='$(call sim_elab,{list},{top})' \
	MUTANT_SIM='$(call sim_run,{list},{top},{seed},{args})' \
	  dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each unit is laid out at full size with the same settings and constraints.
# The netlist comes from a synthesis of the top in which the units keep the
# ports of their text, so that no constant or logic crosses them. The routed
# netlist of unit U is build/pnr/U/results/asap7/U/base/6_final.v.
LAYOUT_BUILD := build/pnr
LAYOUT_SYNTH := $(LAYOUT_BUILD)/synth
LAYOUT_CONFIG := syn/config.mk
# Largest first, so that runs in parallel end close together
LAYOUT_UNITS := oc_place oc_out oc_alloc oc_mcs oc_cmd oc_term oc_seq
LAYOUT_JOBS ?= 1
LAYOUT_NETLIST := $(LAYOUT_SYNTH)/oc_top.v
LAYOUT_CHECK := python3 syn/layout_check.py $(LAYOUT_BUILD)

.PHONY: pnr pnr-synth pnr-units $(LAYOUT_UNITS:%=pnr-%)

pnr: pnr-synth
	@$(MAKE) --no-print-directory -k -j $(LAYOUT_JOBS) pnr-units; \
	echo "layout summary"; $(LAYOUT_CHECK) $(LAYOUT_UNITS)

pnr-synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(LAYOUT_SYNTH)
	@start=$$(date +%s); \
	$(call synth_run,oc_top,$(RTL_LIST),$(SYNTH_SDC),$(LAYOUT_SYNTH),$(SYNTH_LIBS),\
	  $(SYNTH_LEFS),$(SYNTH_UNITS),$(SYNTH_DEFINES),$(SYNTH_PARAMS),rst_n,1); \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	@cat $(LAYOUT_SYNTH)/summary.txt
	@$(call synth_check,$(LAYOUT_SYNTH),oc_top)

pnr-units: $(LAYOUT_UNITS:%=pnr-%)

# The unit's module is cut out of the synthesized top, and the macros that it
# holds are read from its instances.
$(LAYOUT_UNITS:%=pnr-%): pnr-%:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@[ -s $(LAYOUT_NETLIST) ] || { echo "pnr: no netlist $(LAYOUT_NETLIST), run make pnr-synth"; exit 1; }
	@dir=$(LAYOUT_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir; \
	awk -v unit=$* '$$1 == "module" && index($$2, unit "(") == 1 { keep = 1 } \
	  keep { print } keep && $$1 == "endmodule" { exit }' $(LAYOUT_NETLIST) > $$dir/$*.v; \
	grep -q endmodule $$dir/$*.v || { echo "pnr: no module $* in $(LAYOUT_NETLIST)"; exit 1; }; \
	macros=$$(awk '$$1 ~ /^fake(ram|regfile)[0-9a-z_]+$$/ { print $$1 }' $$dir/$*.v | sort -u | paste -s -d ' '); \
	echo "$* layout started, macros: $${macros:-none}"; \
	start=$$(date +%s); status=0; \
	$(call layout_run,$(LAYOUT_CONFIG),$(LAYOUT_BUILD)/$*,$*,$(LAYOUT_BUILD)/$*/$*.v,$$macros,$$dir/layout.log) || status=$$?; \
	echo $$status > $$dir/layout.status; \
	echo $$(( $$(date +%s) - start )) > $$dir/layout.seconds; \
	$(LAYOUT_CHECK) $*
