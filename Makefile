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

.PHONY: help ci lint lint-design lint-checkers lint-common test elab elab-common coverage \
  formal mutants model synth pnr clean

help:
	@echo "make ci          lint, test, elab, mutants, coverage and formal, as CI runs them"
	@echo "make lint        Verilator and slang on the design and on the design with checkers"
	@echo "make test        every test in $(TEST_LIST) (TESTS=regex selects by name)"
	@echo "make elab        synthesis front end on the whole design"
	@echo "make coverage    every test under Verilator: line, branch and functional coverage"
	@echo "make formal      SymbiYosys proofs of formal/*.sby"
	@echo "make lint-common, make elab-common   the same checks on rtl/common alone"
	@echo "make synth       synthesis and timing at the slow corner (SYNTH_TOP=unit for one unit)"
	@echo "make model, mutants, pnr"

ci: lint test elab mutants coverage formal

# Lint
verilator_lint = $(VERILATOR) --lint-only -Wall --assert $(LINT_WAIVERS)
slang_lint = $(SLANG) -Werror -q

lint: lint-design lint-checkers

lint-design: | require-design
	@echo "lint: $(TOP) from $(DESIGN_F)"
	$(verilator_lint) -f $(DESIGN_F) -f $(MACROS_F) --top-module $(TOP)
	$(slang_lint) -f $(DESIGN_F) -f $(MACROS_F) --top $(TOP)

lint-checkers: | require-design require-checkers
	@echo "lint: $(TOP) with checkers from $(CHECKER_F)"
	$(verilator_lint) -f $(DESIGN_F) -f $(CHECKER_F) -f $(MACROS_F) --top-module $(TOP)
	$(slang_lint) -f $(DESIGN_F) -f $(CHECKER_F) -f $(MACROS_F) --top $(TOP)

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
COVERAGE_TIMEOUT ?= 600

coverage:
	dv/coverage/run.py --list $(TEST_LIST) --out $(BUILD)/coverage --jobs $(JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) --target $(COVERAGE_TARGET) $(if $(TESTS),--tests '$(TESTS)')

# Formal proofs: every task of every formal/*.sby, each within FORMAL_TIMEOUT seconds
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

define formal_one
set -uo pipefail
unit=$$1 task=$$2
start=$$SECONDS
(cd formal && timeout --kill-after=10 "$$FORMAL_TIMEOUT" "$$SBY" -f -d "$$FORMAL_DIR/$$unit-$$task" \
  "$$unit.sby" "$$task") >"$$FORMAL_DIR/$$unit-$$task.log" 2>&1
status=$$?
if [[ $$status -eq 0 ]] && grep -q 'DONE (PASS' "$$FORMAL_DIR/$$unit-$$task.log"; then
  echo "PASS $$unit $$task ($$((SECONDS - start))s)"
elif [[ $$status -eq 124 || $$status -eq 137 ]]; then
  echo "FAIL $$unit $$task (timeout after $$((SECONDS - start))s)"
else
  echo "FAIL $$unit $$task ($$((SECONDS - start))s, $$FORMAL_DIR/$$unit-$$task.log)"
  grep -m 3 -E 'failed assertion|unreached cover|ERROR' "$$FORMAL_DIR/$$unit-$$task.log" | sed 's/^/    /'
fi
endef
export formal_one

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@for file in formal/*.sby; do \
	  unit=$$(basename "$$file" .sby); \
	  sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$$/d;s/[[:space:]].*//;p}' "$$file" | \
	    sed "s/^/$$unit /"; \
	done >$(FORMAL_DIR)/tasks.txt
	@echo "formal: $$(wc -l <$(FORMAL_DIR)/tasks.txt) tasks on $(JOBS) jobs, $(FORMAL_TIMEOUT)s each"
	@FORMAL_DIR=$(abspath $(FORMAL_DIR)) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) SBY=$(SBY) \
	  xargs -r -d '\n' -n 1 -P $(JOBS) bash -c 'bash -c "$$formal_one" formal $$1' formal \
	  <$(FORMAL_DIR)/tasks.txt | tee $(FORMAL_DIR)/results.txt
	@passed=$$(grep -c '^PASS' $(FORMAL_DIR)/results.txt || true); \
	  failed=$$(grep -c '^FAIL' $(FORMAL_DIR)/results.txt || true); \
	  echo "$$passed passed, $$failed failed"; \
	  if [[ $$((passed + failed)) -ne $$(wc -l <$(FORMAL_DIR)/tasks.txt) ]]; then \
	    echo "error: not every task reported" >&2; exit 1; fi; \
	  [[ $$passed -gt 0 && $$failed -eq 0 ]]

# Synthesis and timing of the whole design (SYNTH_TOP=unit for one unit)
synth: | require-design
	@$(synth_run)

# Mutants of the enabled units, each on a copy of the RTL
MUTANT_TABLE ?= dv/mutants/mutants.rst
MUTANT_TIMEOUT ?= 300

mutants:
	SIMULATOR=$(SIMULATOR) dv/mutants/run.py --table $(MUTANT_TABLE) --only-enabled \
	  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --out $(BUILD)/mutants

# Steps not yet in place

model:
	@if [[ ! -x model/run.sh ]]; then echo "error: model/run.sh is missing" >&2; exit 1; fi
	model/run.sh

pnr:
	@echo "error: the layout is not available yet: syn/ holds no flow configuration" >&2
	@exit 1

clean:
	rm -rf $(BUILD)
