# =============================================================================
# Makefile: lint, structural checks and tests
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

include tools/tools.mk

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

TOP          ?= sl_tsn_switch
FILELIST     ?= rtl/sl_tsn_switch.f
BUILDS       ?= large small
BUILD_DIR    ?= build
PYTHON       ?= python3
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 600
TESTS        ?=
# Tests of the whole switch take the longest and are started first
TEST_FIRST   ?= top_* regs_top*
LINT_WAIVERS ?= lint/waivers.vlt

# A single build can be picked with BUILD=large or BUILD=small
ifdef BUILD
  BUILDS := $(BUILD)
endif

ifneq ($(filter-out large small,$(BUILDS)),)
  $(error unknown build '$(filter-out large small,$(BUILDS))', use large or small)
endif

define_for = $(if $(filter small,$(1)),$(2))

# Fails the recipe when the first word of a command is not on PATH
define require
@command -v $(firstword $(1)) >/dev/null 2>&1 \
	  || { echo "error: '$(firstword $(1))' not found on PATH" >&2; exit 1; }
endef

.PHONY: help lint elab test clean check-tools \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint   lint of the whole design, builds: $(BUILDS)"
	@echo "make elab   structural checks of synthesis, builds: $(BUILDS)"
	@echo "make test   every test of dv/*/tests.list (TESTS=pattern to filter)"
	@echo "make mutants  the mutants of units that have joined, each against its test"
	@echo "make formal  the formal property sets of formal/*.sby"
	@echo "make synth  synthesis and timing of the units and the switch (outside CI)"
	@echo "make pnr    placement and routing of the units without RAM macros (outside CI)"
	@echo "make equiv  equivalence of the routed units with their RTL, after make pnr (outside CI)"
	@echo "make model  the Murphi protocol models (outside CI)"
	@echo "make gatesim  the testbench on the netlist of synth-$(TOP) (outside CI)"
	@echo "make clean  remove $(BUILD_DIR)/"
	@echo "Tool settings are in tools/tools.mk, see tools/README.rst."

check-tools:
	@missing=0; \
	for tool in $(REQUIRED_TOOLS); do \
	  if ! command -v $$tool >/dev/null 2>&1; then \
	    echo "error: required tool '$$tool' not found on PATH" >&2; missing=1; \
	  fi; \
	done; \
	exit $$missing

$(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/test:
	@mkdir -p $@

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: | $(BUILD_DIR)/lint
	$(call require,$(VERILATOR_LINT))
	$(call require,$(SLANG_LINT))
	@test -f $(FILELIST) || { echo "error: missing file list $(FILELIST)" >&2; exit 1; }
	@echo "lint $*: verilator"
	$(VERILATOR_LINT) $(call define_for,$*,$(SMALL_DEFINE)) $(LINT_WAIVERS) \
	  -f $(FILELIST) --top-module $(TOP) 2>&1 | tee $(BUILD_DIR)/lint/$*-verilator.log
	@echo "lint $*: slang"
	$(SLANG_LINT) $(call define_for,$*,$(SMALL_DEFINE)) \
	  -f $(FILELIST) --top $(TOP) 2>&1 | tee $(BUILD_DIR)/lint/$*-slang.log
	@echo "lint $*: passed"

# -----------------------------------------------------------------------------
# Structural checks of synthesis
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: | $(BUILD_DIR)/elab
	$(call require,$(SYNTH_LINT))
	@test -f $(FILELIST) || { echo "error: missing file list $(FILELIST)" >&2; exit 1; }
	@echo "elab $*"
	$(SYNTH_LINT) $(call define_for,$*,$(SYNTH_SMALL_DEFINE)) \
	  --top $(TOP) -f $(FILELIST) 2>&1 | tee $(BUILD_DIR)/elab/$*.log
	@echo "elab $*: passed"

# -----------------------------------------------------------------------------
# Simulation tests
# -----------------------------------------------------------------------------

test: | $(BUILD_DIR)/test
	$(call require,$(SIM))
	SIM='$(SIM)' SIM_SMALL_DEFINE='$(SIM_SMALL_DEFINE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	  $(PYTHON) scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --log-dir $(BUILD_DIR)/test --first '$(TEST_FIRST)' $(if $(TESTS),--filter '$(TESTS)')

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

# Each mutant is applied to a copy of the tree under $(BUILD_DIR)/mutants and
# run against the test that the table names
MUTANT_TIMEOUT ?= 900

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

# Each formal/*.sby is a property set. Its copy under $(FORMAL_DIR) has the
# folders filled in, and the free list reads a package cut down to 8 cells.
# A set passes only when every task ends in PASS; a failure, an error, an
# undecided proof or a time-out fails the target.
FORMAL_DIR     ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_SETS    ?= res_fifo cdc_fifo free_list cls_arb cls_arb_large

.PHONY: formal $(addprefix formal-,$(FORMAL_SETS))

formal: $(addprefix formal-,$(FORMAL_SETS))
	@cat $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_SETS)))
	@echo "formal: passed"

$(FORMAL_DIR)/src/sl_pkg.sv: rtl/common/sl_pkg.sv
	@mkdir -p $(dir $@)
	sed -e '/ifdef SL_BUILD_SMALL/,/else/ s/NumCells = [0-9]*;/NumCells = 8;/' \
	  -e '/ifdef SL_BUILD_SMALL/,/else/ s/NumBanks = [0-9]*;/NumBanks = 2;/' $< > $@
	@grep -q 'NumCells = 8;' $@ && grep -q 'NumBanks = 2;' $@ \
	  || { echo "error: the cell count of $< could not be cut down" >&2; rm -f $@; exit 1; }

$(addprefix formal-,$(FORMAL_SETS)): formal-%: $(FORMAL_DIR)/src/sl_pkg.sv
	$(call require,$(SBY))
	$(call require,$(YOSYS))
	@for tool in $(FORMAL_SOLVERS); do \
	  command -v $$tool >/dev/null 2>&1 \
	    || { echo "error: '$$tool' not found on PATH" >&2; exit 1; }; \
	done
	@test -f formal/$*.sby || { echo "error: missing formal/$*.sby" >&2; exit 1; }
	@rm -rf $(FORMAL_DIR)/$* && mkdir -p $(FORMAL_DIR)/$*
	sed -e 's#@ROOT@#$(CURDIR)#g' -e 's#@SRC@#$(abspath $(FORMAL_DIR))/src#g' \
	  formal/$*.sby > $(FORMAL_DIR)/$*/$*.sby
	@echo "formal $*"
	@status=0; cd $(FORMAL_DIR)/$* && \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f $*.sby > $*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "error: formal $* did not finish within $(FORMAL_TIMEOUT) s" >&2; exit 1; \
	fi; \
	done=$$(grep -c 'DONE (' $*.log || true); \
	passed=$$(grep -c 'DONE (PASS, rc=0)' $*.log || true); \
	if [ $$status -ne 0 ] || [ "$$done" -eq 0 ] || [ "$$done" -ne "$$passed" ]; then \
	  grep -E 'summary|DONE' $*.log | tail -20 >&2; \
	  echo "error: formal $* did not pass, see $(FORMAL_DIR)/$*/$*.log" >&2; exit 1; \
	fi; \
	grep -E 'summary: (engine_[0-9]+ .*returned|successful proof)' $*.log \
	  | sed -e 's/^SBY [0-9:]* //' > ../$*.result


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

include tools/synth.mk

# The buffer and queue manager come last, as they change most often
SYNTH_UNITS ?= sl_rx_mac sl_tx_mac sl_time_core sl_time_replica sl_classifier \
               sl_egress_sched sl_regs sl_port sl_seq_unit sl_estop sl_watchdog \
               sl_buffer sl_queue_mgr
SYNTH_DIR   ?= $(BUILD_DIR)/synth

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS) $(TOP))

synth: $(addprefix synth-,$(SYNTH_UNITS) $(TOP))
	@$(PYTHON) syn/summary.py $(SYNTH_DIR) $(SYNTH_UNITS) $(TOP)

$(addprefix synth-,$(SYNTH_UNITS) $(TOP)): synth-%:
	$(call require,$(SYNTH_PROGRAM))
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@echo "synth $*"
	$(SYNTH_RUN) top $* list $(FILELIST) out $(SYNTH_DIR)/$* \
	  sdc $(if $(filter $(TOP),$*),syn/constraints.sdc,syn/unit.sdc) \
	  $(call synth_stages,$(SYNTH_DIR)/$*) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/synth.log >&2; exit 1; }
	@if grep -E '$(SYNTH_SDC_WARNING)' $(SYNTH_DIR)/$*/synth.log >&2; then \
	  echo "error: synthesis of $* did not run every constraint, see $(SYNTH_DIR)/$*/synth.log" >&2; \
	  exit 1; \
	fi

# -----------------------------------------------------------------------------
# Gate-level simulation, run outside CI
# -----------------------------------------------------------------------------

include tools/gatesim.mk

# The testbench runs on the netlist that synth-$(TOP) wrote, with the cell and
# RAM macro models, from X. The idle run checks that every control output is
# known on every cycle after reset for at least GATESIM_IDLE_CYCLES core
# cycles. The test run sends frames end to end through the scoreboard, with
# the same check. GATESIM_BUILD=small compiles the testbench for the small
# build, whose netlist GATESIM_NETLIST must then name.
GATESIM_DIR         ?= $(BUILD_DIR)/gatesim
GATESIM_BUILD       ?= large
GATESIM_NETLIST     ?= $(SYNTH_DIR)/$(TOP)/netlist.v
GATESIM_TEST        ?= smoke
GATESIM_SEED        ?= 1
GATESIM_IDLE_CYCLES ?= 10000
GATESIM_TIMEOUT     ?= 3600

ifneq ($(filter-out large small,$(GATESIM_BUILD)),)
  $(error unknown build '$(GATESIM_BUILD)', use large or small)
endif

.PHONY: gatesim gatesim-idle gatesim-test gatesim-inputs

gatesim: gatesim-idle gatesim-test
	@cat $(GATESIM_DIR)/idle.result $(GATESIM_DIR)/test.result
	@echo "gatesim: passed"

gatesim-inputs:
	$(call require,$(SIM_PROGRAM))
	@test -f $(GATESIM_NETLIST) || { echo "error: no netlist at $(GATESIM_NETLIST), run make synth-$(TOP) first" >&2; exit 1; }
	@for file in $(GATESIM_CELLS); do \
	  test -f $$file || { echo "error: missing cell model $$file" >&2; exit 1; }; \
	done
	@mkdir -p $(GATESIM_DIR)

# Runs one test on the netlist: $(1) run name, $(2) plusargs, $(3) fewest core
# cycles to be checked known
define run_gatesim
	@echo "gatesim $(1): $(2)"
	@rm -f $(GATESIM_DIR)/$(1).result
	@start=$$(date +%s); status=0; \
	timeout $(GATESIM_TIMEOUT) $(GATESIM_SIM) $(call define_for,$(GATESIM_BUILD),$(SIM_SMALL_DEFINE)) \
	  -f dv/tb/sl_tb_netlist.f $(GATESIM_CELLS) $(GATESIM_NETLIST) \
	  --top tb_top --seed $(GATESIM_SEED) $(2) > $(GATESIM_DIR)/$(1).log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	log=$(GATESIM_DIR)/$(1).log; \
	if [ $$status -eq 124 ]; then \
	  echo "error: gatesim $(1) did not finish within $(GATESIM_TIMEOUT) s" >&2; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'TEST PASSED' $$log \
	   || grep -Eq 'TEST FAILED|\b(Error|ERROR|Fatal|FATAL)\b|\$$fatal' $$log; then \
	  grep -E 'TEST FAILED|ERROR|Error|Fatal' $$log | head -20 >&2; \
	  echo "error: gatesim $(1) failed (exit $$status), see $$log" >&2; exit 1; \
	fi; \
	start_x=$$(sed -n 's/^known outputs: \([0-9]*\) bits unknown before reset$$/\1/p' $$log); \
	summary=$$(grep -E '^known outputs: [0-9]+ core cycles, port cycles( [0-9]+)+, [0-9]+ unknown$$' $$log); \
	if [ -z "$$start_x" ] || [ -z "$$summary" ]; then \
	  echo "error: gatesim $(1) gave no count of known outputs, see $$log" >&2; exit 1; \
	fi; \
	if [ "$$start_x" -eq 0 ]; then \
	  echo "error: gatesim $(1) had no unknown output before reset, so it did not start from X" >&2; exit 1; \
	fi; \
	core=$$(echo "$$summary" | sed 's/^known outputs: \([0-9]*\) core cycles.*/\1/'); \
	unknown=$$(echo "$$summary" | sed 's/.*, \([0-9]*\) unknown$$/\1/'); \
	fewest=$$(echo "$$summary" | sed 's/.*port cycles\(.*\), [0-9]* unknown$$/\1/' | tr ' ' '\n' | sed '/^$$/d' | sort -n | head -1); \
	if [ "$$unknown" -ne 0 ] || [ "$$core" -lt $(3) ] || [ "$$fewest" -eq 0 ]; then \
	  echo "error: gatesim $(1): $$unknown unknown outputs, $$core core cycles checked (at least $(3) needed), fewest port cycles $$fewest" >&2; exit 1; \
	fi; \
	echo "gatesim $(1): passed in $$seconds s, $$start_x output bits unknown before reset, known after it for $$core core cycles and at least $$fewest cycles of each port" \
	  | tee $(GATESIM_DIR)/$(1).result
endef

gatesim-idle: gatesim-inputs
	$(call run_gatesim,idle,+TEST=idle +IDLE_CYCLES=$(GATESIM_IDLE_CYCLES),$(GATESIM_IDLE_CYCLES))

gatesim-test: gatesim-inputs
	$(call run_gatesim,test,+TEST=$(GATESIM_TEST),1)

# -----------------------------------------------------------------------------
# Placement and routing, run outside CI
# -----------------------------------------------------------------------------

include tools/pnr.mk

# The switch is far past the size that is laid out whole, so its units are
# laid out one at a time. Units with RAM macros are not in this list, as they
# need macro placement.
PNR_ALL_UNITS := sl_regs sl_tx_mac sl_time_replica sl_time_core sl_rx_mac sl_port sl_estop
PNR_UNITS     ?= $(PNR_ALL_UNITS)
PNR_DIR       ?= $(BUILD_DIR)/pnr
PNR_TIMEOUT   ?= 7200

.PHONY: pnr $(addprefix pnr-,$(PNR_ALL_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@$(PYTHON) pnr/summary.py $(PNR_DIR) $(PNR_UNITS)

# Each unit is synthesized again first, so the layout follows its RTL
$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
	$(call require,$(PNR_PROGRAM))
	@test -f $(PNR_FLOW_HOME)/Makefile \
	  || { echo "error: no flow Makefile in '$(PNR_FLOW_HOME)'" >&2; exit 1; }
	$(MAKE) --no-print-directory synth-$* SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=1
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*"
	@start=$$(date +%s); status=0; \
	timeout $(PNR_TIMEOUT) $(PNR_RUN) UNIT=$* WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  $(abspath $(PNR_DIR)/$*)/$(call pnr_flow_target,$*) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "error: layout of $* did not finish within $(PNR_TIMEOUT) s" >&2; exit 1; \
	elif [ $$status -ne 0 ]; then \
	  tail -30 $(PNR_DIR)/$*/flow.log >&2; exit 1; \
	fi; \
	echo "runtime=$$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/runtime.txt
	@cp $(PNR_DIR)/$*/$(call pnr_reports,$*)/pnr_summary.txt $(PNR_DIR)/$*/summary.txt
	@cat $(PNR_DIR)/$*/runtime.txt >> $(PNR_DIR)/$*/summary.txt
	@$(PYTHON) pnr/summary.py $(PNR_DIR) $*

# -----------------------------------------------------------------------------
# Equivalence of the routed netlists, run outside CI
# -----------------------------------------------------------------------------

include tools/equiv.mk

# Each check compares the routed netlist of make pnr-UNIT with the RTL. The
# check runs in the real path of its folder, with its inputs one folder below.
EQUIV_DIR         ?= $(BUILD_DIR)/equiv
EQUIV_DUAL_UNITS  := sl_time_replica sl_port
equiv_clocks       = $(if $(filter $(1),$(EQUIV_DUAL_UNITS)),clk_core_i clk_port_i,clk_i)

.PHONY: equiv $(addprefix equiv-,$(PNR_ALL_UNITS))

equiv: $(addprefix equiv-,$(PNR_UNITS))

$(addprefix equiv-,$(PNR_ALL_UNITS)): equiv-%:
	$(call require,$(EQUIV_PROGRAM))
	$(call require,$(SYNTH_PROGRAM))
	@test -f $(PNR_DIR)/$*/$(call pnr_netlist,$*) \
	  || { echo "error: no routed netlist of $*, run make pnr-$* first" >&2; exit 1; }
	@test -d $(SYNTH_DIR)/$*/stages \
	  || { echo "error: no synthesis steps of $*, run make pnr-$* first" >&2; exit 1; }
	@rm -rf $(EQUIV_DIR)/$* && mkdir -p $(EQUIV_DIR)/$*/in
	@echo "equiv $*"
	$(call equiv_reference,$*,$(FILELIST),$(EQUIV_DIR)/$*) > $(EQUIV_DIR)/$*/ref.log 2>&1 \
	  || { tail -20 $(EQUIV_DIR)/$*/ref.log >&2; exit 1; }
	@cp $(PNR_DIR)/$*/$(call pnr_netlist,$*) $(EQUIV_DIR)/$*/in/net.v
	@cp -r $(SYNTH_DIR)/$*/stages $(EQUIV_DIR)/$*/in/stages
	$(call equiv_job,$*,$(call equiv_clocks,$*),$(EQUIV_DIR)/$*)
	@cd $$(realpath $(EQUIV_DIR)/$*) && status=0 && \
	  $(EQUIV_RUN) > run.log 2>&1 || status=$$?; \
	  echo "status=$$status" > status.txt; \
	  tail -5 run.log; \
	  if [ $$status -ne 0 ]; then \
	    echo "error: equivalence of $* not proved (exit $$status), see $(EQUIV_DIR)/$*/run.log" >&2; exit 1; \
	  fi
	@echo "equiv $*: passed"

# -----------------------------------------------------------------------------
# Protocol models, run outside CI
# -----------------------------------------------------------------------------

MODEL_DIR     ?= $(BUILD_DIR)/model
MODEL_TIMEOUT ?= 300
RUMUR         ?= rumur
MODEL_CC      ?= cc -O2 -mcx16

# The counts-only receiver must be caught delivering a damaged frame, and the
# same run with the running CRC must pass.
MODEL_WRAP_SET = -e 's/^  NumPre     : .*/  NumPre     : 2;/' \
                 -e 's/^  NumExp     : .*/  NumExp     : 1;/' \
                 -e 's/^  MaxFrag    : .*/  MaxFrag    : 6;/' \
                 -e 's/^  MaxLoss    : .*/  MaxLoss    : 4;/' \
                 -e 's/^  MaxCorrupt : .*/  MaxCorrupt : 0;/' \
                 -e 's/^  MaxTxReset : .*/  MaxTxReset : 0;/' \
                 -e 's/^  MaxRxReset : .*/  MaxRxReset : 0;/'

.PHONY: model model-tool

model-tool:
	@if ! command -v $(RUMUR) >/dev/null 2>&1; then \
	  echo "model: $(RUMUR) not found, installing the rumur package"; \
	  apt-get install -y rumur || { echo "error: rumur could not be installed" >&2; exit 1; }; \
	fi
	@command -v $(RUMUR) >/dev/null 2>&1 \
	  || { echo "error: '$(RUMUR)' still not found on PATH" >&2; exit 1; }

$(MODEL_DIR):
	@mkdir -p $@

# Runs one model: $(1) name, $(2) source, $(3) pass or fail, $(4) expected error
define run_model
	@echo "model $(1)"
	$(RUMUR) --deadlock-detection stuck --output $(MODEL_DIR)/$(1).c $(2) \
	  2>&1 | tee $(MODEL_DIR)/$(1).gen.log
	$(MODEL_CC) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c -lpthread
	@status=0; \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "error: model $(1) did not finish within $(MODEL_TIMEOUT) s" >&2; exit 1; \
	fi; \
	summary=$$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired in' $(MODEL_DIR)/$(1).log | tail -1); \
	if [ -z "$$summary" ]; then \
	  echo "error: model $(1) gave no state count, see $(MODEL_DIR)/$(1).log" >&2; exit 1; \
	fi; \
	if [ "$(3)" = pass ]; then \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$(1).log; then \
	    echo "error: model $(1) failed, see $(MODEL_DIR)/$(1).log" >&2; exit 1; \
	  fi; \
	else \
	  if [ $$status -eq 0 ] || ! grep -q '$(4)' $(MODEL_DIR)/$(1).log; then \
	    echo "error: model $(1) did not find '$(4)', see $(MODEL_DIR)/$(1).log" >&2; exit 1; \
	  fi; \
	fi; \
	echo "$(1): $(3)ed as expected,$$summary" | tr -s ' \t' ' ' | tee -a $(MODEL_DIR)/summary.txt
endef

model: model-tool | $(MODEL_DIR)
	@rm -f $(MODEL_DIR)/summary.txt
	$(call run_model,preemption,model/preemption.m,pass,)
	$(call run_model,recovery,model/recovery.m,pass,)
	sed $(MODEL_WRAP_SET) -e 's/^  CrcCheck   : .*/  CrcCheck   : 1;/' \
	  model/preemption.m > $(MODEL_DIR)/preemption_wrap.m
	$(call run_model,preemption_wrap,$(MODEL_DIR)/preemption_wrap.m,pass,)
	sed $(MODEL_WRAP_SET) -e 's/^  CrcCheck   : .*/  CrcCheck   : 0;/' \
	  model/preemption.m > $(MODEL_DIR)/preemption_counts_only.m
	$(call run_model,preemption_counts_only,$(MODEL_DIR)/preemption_counts_only.m,fail,damaged frame delivered)
	@echo "model: passed"

# -----------------------------------------------------------------------------
# Line and branch coverage, run outside CI
# -----------------------------------------------------------------------------

# Every test of dv/*/tests.list runs on a coverage build of Verilator, and
# lcov reports the merged data. COVER_TESTS=pattern picks a subset of them,
# BUILD=large one build.
VERILATOR_COVERAGE ?= verilator_coverage
COVER_DIR          ?= $(BUILD_DIR)/coverage
COVER_TESTS        ?=
COVER_TIMEOUT      ?= 1800
COVER_TARGET       ?= 90

.PHONY: coverage coverage-tool

coverage-tool:
	@if ! command -v $(LCOV) >/dev/null 2>&1 || ! command -v $(GENHTML) >/dev/null 2>&1; then \
	  echo "coverage: $(LCOV) or $(GENHTML) not found, installing the lcov package"; \
	  apt-get install -y lcov || { echo "error: lcov could not be installed" >&2; exit 1; }; \
	fi
	$(call require,$(LCOV))
	$(call require,$(GENHTML))

coverage: coverage-tool
	$(call require,$(VERILATOR))
	$(call require,$(VERILATOR_COVERAGE))
	VERILATOR='$(VERILATOR)' VERILATOR_COVERAGE='$(VERILATOR_COVERAGE)' \
	  LCOV='$(LCOV)' GENHTML='$(GENHTML)' COVER_SMALL_DEFINE='$(SMALL_DEFINE)' \
	  $(PYTHON) scripts/coverage.py --jobs $(JOBS) --timeout $(COVER_TIMEOUT) \
	  --target $(COVER_TARGET) --builds '$(BUILDS)' --out-dir $(COVER_DIR) \
	  $(if $(COVER_TESTS),--filter '$(COVER_TESTS)')
