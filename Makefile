# Chamonix-DCOH build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
TOP := chx_dcoh
DESIGN_F := rtl/chx_dcoh.f
CHECKER_F := rtl/chx_dcoh_chk.f
MACROS_F := dv/macros/macros.f
COMMON_F := rtl/common/common.f
COMMON_CHECKER_F := rtl/common/chk/common_chk.f
COMMON_TOPS := chx_fifo chx_credit_counter chx_rr_arb chx_find_first chx_reset_sync \
  chx_ram_sp chx_ram_1r1w
LINT_WAIVERS := rtl/lint/verilator.vlt
ELAB_BLACKBOX ?=
TESTS ?=
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang

export TMPDIR := /tmp

include tools/sim.mk
include tools/elab.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gatesim.mk

.PHONY: help ci ci-simulate ci-coverage ci-prove costs lint lint-design lint-checkers lint-common test elab \
  elab-common coverage coverage-build formal mutants model synth pnr pnr-unit pnr-timing gatesim clean

help:
	@echo "make ci          lint, test, elab, mutants, coverage and formal, as CI runs them"
	@echo "make lint        Verilator and slang on the design and on the design with checkers"
	@echo "make test        every test in $(TEST_LIST) (TESTS=regex selects by name)"
	@echo "make elab        synthesis front end on the whole design"
	@echo "make coverage    every test under Verilator: line, branch and functional coverage"
	@echo "make coverage-build   the coverage testbenches alone"
	@echo "make formal      SymbiYosys proofs of formal/*.sby"
	@echo "make lint-common, make elab-common   the same checks on rtl/common alone"
	@echo "make synth       synthesis and timing at the slow corner (SYNTH_TOP=unit for one unit)"
	@echo "make pnr         layout of every unit, equivalence, and gatesim (PNR_UNITS=list)"
	@echo "make pnr-unit    layout and equivalence of one unit (PNR_UNIT=name)"
	@echo "make pnr-timing  port timing of a finished unit layout (PNR_UNIT=name, PORT_LATENCY=ps)"
	@echo "make gatesim     smoke test and reset from unknown state on the synthesized netlist"
	@echo "make costs       rewrite .ci/costs.txt from the results of the last runs"
	@echo "make model, mutants"

# Run three chains at once, each on JOBS jobs, so the cores stay busy while one chain waits on a
# long build or a long run. Every limit inside them is in processor time, so sharing the cores
# makes a run slower but does not fail it.
CI_CHAINS := ci-simulate ci-coverage ci-prove
CI_COSTS := .ci/costs.txt

ci:
	@$(MAKE) --no-print-directory -k -j$(words $(CI_CHAINS)) $(CI_CHAINS)

ci-simulate:
	@status=0; $(call ci_step,lint) || status=1; $(call ci_step,test) || status=1; \
	  $(call ci_step,mutants) || status=1; exit $$status

ci-coverage:
	@$(call ci_step,coverage)

ci-prove:
	@status=0; $(call ci_step,elab) || status=1; $(call ci_step,formal) || status=1; exit $$status

# Run one target with its name before each line, and report its wall and processor time
define ci_step
( start=$$SECONDS; status=0; TIMEFORMAT='%U %S'; mkdir -p $(BUILD); \
  { time { $(MAKE) --no-print-directory $(1) 2>&1 | sed -u 's/^/[$(1)] /'; }; } \
    2>$(BUILD)/ci-$(1).times || status=$$?; \
  echo "ci: $(1) took $$((SECONDS - start))s and \
$$(tail -n 1 $(BUILD)/ci-$(1).times | awk '{ printf "%.0f", $$1 + $$2 }')s processor, exit $$status"; \
  exit $$status )
endef

# Processor seconds of every CI job, from the results of the last test, coverage and formal runs
costs:
	.ci/costs.py --build $(BUILD) --out $(CI_COSTS)

# Lint
verilator_lint = $(VERILATOR) --lint-only -Wall --assert $(LINT_WAIVERS)
slang_lint = $(SLANG) -Werror -q

# Run both builds at once, and Verilator beside slang in each
lint:
	@$(MAKE) --no-print-directory -j2 --output-sync=target lint-design lint-checkers

lint-design: LINT_FILES = -f $(DESIGN_F) -f $(MACROS_F)
lint-checkers: LINT_FILES = -f $(DESIGN_F) -f $(CHECKER_F) -f $(MACROS_F)
lint-design: | require-design
lint-checkers: | require-design require-checkers

lint-design lint-checkers:
	@echo "lint: $(TOP) from $(LINT_FILES)"
	$(verilator_lint) $(LINT_FILES) --top-module $(TOP) & verilator=$$!; \
	  status=0; $(slang_lint) $(LINT_FILES) --top $(TOP) || status=1; \
	  wait $$verilator || status=1; exit $$status

lint-common:
	@for top in $(COMMON_TOPS); do \
	  echo "lint: $$top"; \
	  $(verilator_lint) -f $(COMMON_F) -f $(COMMON_CHECKER_F) -f $(MACROS_F) --top-module $$top; \
	  $(slang_lint) -f $(COMMON_F) -f $(COMMON_CHECKER_F) -f $(MACROS_F) --top $$top; \
	done

require-design:
	@if [[ ! -f $(DESIGN_F) ]]; then echo "error: $(DESIGN_F) is missing" >&2; exit 1; fi

require-checkers:
	@if [[ ! -f $(CHECKER_F) ]]; then echo "error: $(CHECKER_F) is missing" >&2; exit 1; fi

# Tests
test:
	$(test_run)

# Elaboration
elab: | require-design
	$(call elab_run,$(TOP),$(DESIGN_F),$(BUILD)/elab)

elab-common:
	@for top in $(COMMON_TOPS); do \
	  $(call elab_run,$$top,$(COMMON_F),$(BUILD)/elab-common); \
	done

# Coverage: every listed test under Verilator, merged
COVERAGE_TARGET := 90
COVERAGE_TIMEOUT ?= 3000

coverage_run = TEST_LIST=$(TEST_LIST) COVERAGE_OUT=$(BUILD)/coverage JOBS=$(JOBS) TESTS='$(TESTS)' \
  COVERAGE_TIMEOUT=$(COVERAGE_TIMEOUT) COVERAGE_TARGET=$(COVERAGE_TARGET) \
  COVERAGE_COSTS=$(CI_COSTS) dv/coverage/run.sh

coverage:
	$(coverage_run)

# The testbenches alone, which a later make coverage takes as they are unless a source changed
coverage-build:
	COVERAGE_BUILD_ONLY=1 $(coverage_run)

# Formal proofs: every task of every formal/*.sby, each within FORMAL_TIMEOUT seconds
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

formal:
	@rm -rf $(FORMAL_DIR)
	SBY=$(SBY) formal/run.sh --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) --out $(FORMAL_DIR) \
	  --costs $(CI_COSTS) $(if $(FORMAL_TASKS),--tasks '$(FORMAL_TASKS)')

# Synthesis and timing of the whole design (SYNTH_TOP=unit for one unit)
synth: | require-design
	@$(synth_run)

# Mutants of the enabled units, each on a copy of the RTL
MUTANT_TABLE ?= dv/mutants/mutants.rst
MUTANT_TIMEOUT ?= 300
MUTANT_FLAGS ?=

mutants:
	SIMULATOR=$(SIMULATOR) dv/mutants/run.py --table $(MUTANT_TABLE) \
	  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --out $(BUILD)/mutants \
	  --costs $(CI_COSTS) $(MUTANT_FLAGS)

# Steps not yet in place

model:
	@if [[ ! -x model/run.sh ]]; then echo "error: model/run.sh is missing" >&2; exit 1; fi
	model/run.sh

# Layout of every unit, then the netlist checks of the whole design
pnr: | require-design
	@failed=""; \
	  for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	  done; \
	  $(MAKE) --no-print-directory gatesim || failed="$$failed gatesim"; \
	  if [[ -n $$failed ]]; then echo "pnr: FAIL$$failed" >&2; exit 1; fi; \
	  echo "pnr: PASS $(PNR_UNITS) gatesim"

# Layout of one unit (PNR_UNIT=name)
pnr-unit: | require-design
	@$(pnr_unit_run)

# Port timing of a finished unit layout (PORT_LATENCY="WC 430 BC 250", one value, or none)
pnr-timing:
	@$(pnr_timing_run)

# Top-level test and reset from unknown state on the synthesized netlist
gatesim: | require-design
	@bash -c "$$gatesim_run"

clean:
	rm -rf $(BUILD)
