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
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang

export TMPDIR := /tmp

include tools/sim.mk
include tools/elab.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gatesim.mk

.PHONY: help ci lint lint-design lint-checkers lint-common test elab elab-common coverage \
  formal mutants model synth pnr pnr-unit gatesim clean

help:
	@echo "make ci          lint, test, elab and mutants, as CI runs them"
	@echo "make lint        Verilator and slang on the design and on the design with checkers"
	@echo "make test        every test in $(TEST_LIST) (TESTS=regex selects by name)"
	@echo "make elab        synthesis front end on the whole design"
	@echo "make coverage    line and branch coverage under Verilator"
	@echo "make formal      SymbiYosys proofs of formal/*.sby"
	@echo "make lint-common, make elab-common   the same checks on rtl/common alone"
	@echo "make synth       synthesis and timing at the slow corner (SYNTH_TOP=unit for one unit)"
	@echo "make pnr         layout of every unit, equivalence, and gatesim (PNR_UNITS=list)"
	@echo "make pnr-unit    layout and equivalence of one unit (PNR_UNIT=name)"
	@echo "make gatesim     smoke test and reset from unknown state on the synthesized netlist"
	@echo "make model, mutants"

ci: lint test elab mutants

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

# Coverage: a chosen set of listed tests, built once per testbench and parameter set by Verilator
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions
COVERAGE_CONFIG := dv/coverage/verilator.vlt
COVERAGE_TARGET := 90
COVERAGE_BUILD_JOBS ?= 4
COVERAGE_TESTS ?= ^(fifo_depth(1|3|16)|rr_arb_n(1|5)|credit_max(1|12)|ram_sp_(640x100|flops)|$\
  ram_1r1w_(200x64|flops)|host_if_seed[12]|ctrl_seed[12]|ctrl_drains|snoop_engine_seed[12]|$\
  evict_engine_seed[12]|axi_port_(random|few_ids|light)|tag_pipe_(hits|nodata|edata|modes|drain|$\
  pressure|kept_tail|scarce)|tracker_(seed[12]|full|hot_line)|smoke|random_rw|random_coherent|$\
  random_coherent_err|snoop_storm|axi_errors|reset_mid_traffic|sys_region_(rso|stream|overlap)|$\
  sys_snoop_before_data|smoke_random_init|proto_grant_data_read_e_write|proto_two_snoops_m|$\
  proto_evict_dirty_inv_drop_on|proto_evict_dirty_cur_pull|proto_err_rdshared|$\
  proto_bad_evict_opcode|proto_upgrade_lost_data|proto_vio_(orphan|no_credit|snoop_opcode|$\
  grant_snooped|snoop_conflict)|proto_evict_free_race)$$

# Build one testbench: directory, file list, top, then its parameters and C sources
define coverage_build
set -euo pipefail
directory=$$1 filelist=$$2 top=$$3
shift 3
start=$$SECONDS
# Reuse a build when no file it was made from has changed since
if [[ -x $$directory/obj/sim ]] && compgen -G "$$directory/obj/*__ver.d" >/dev/null; then
  mapfile -t sources < <(sed 's/^[^:]*://' "$$directory"/obj/*__ver.d | tr -s ' \\' '\n\n' | grep -v '^$$')
  sources+=("$$CONFIG")
  for word in "$$@"; do
    if [[ $$word == *.c ]]; then sources+=("$$word"); fi
  done
  missing=0
  for source in "$${sources[@]}"; do [[ -e $$source ]] || missing=1; done
  if [[ $$missing -eq 0 && -z $$(find "$${sources[@]}" -newer "$$directory/obj/sim" | head -n 1) ]]; then
    echo "REUSED $${directory##*/}"
    exit 0
  fi
fi
if $$VERILATOR --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
    --timescale 1ns/1ps "$$CONFIG" -f "$$filelist" --top-module "$$top" "$$@" \
    -j "$$BUILD_JOBS" --Mdir "$$directory/obj" -o sim >"$$directory/build.log" 2>&1; then
  echo "BUILT $${directory##*/} ($$((SECONDS - start))s)"
else
  echo "FAIL $${directory##*/} (build, $$((SECONDS - start))s, $$directory/build.log)"
fi
endef
export coverage_build

# Run one test on its build: name, build directory, seed, then plusargs
define coverage_run
set -euo pipefail
name=$$1 build=$$2 seed=$$3
shift 3
directory=$$COVERAGE_DIR/runs/$$name
mkdir -p "$$directory"
start=$$SECONDS
if [[ ! -x $$build/obj/sim ]]; then
  echo "FAIL $$name (no build)"
  exit 0
fi
binary=$$(cd "$$build/obj" && pwd)/sim
if (cd "$$directory" && "$$binary" +verilator+seed+$$seed +verilator+rand+reset+2 \
    +verilator+coverage+file+coverage.dat "$$@") >"$$directory/sim.log" 2>&1 &&
    grep -q '^TEST PASSED' "$$directory/sim.log" &&
    ! grep -q -E '^%(Error|Fatal)|TEST FAILED|Assertion failed' "$$directory/sim.log" &&
    [[ -s $$directory/coverage.dat ]]; then
  echo "PASS $$name ($$((SECONDS - start))s)"
else
  echo "FAIL $$name (run, $$((SECONDS - start))s, $$directory/sim.log)"
fi
endef
export coverage_run

# Sort the chosen test lines into builds and runs
define coverage_plan
set -euo pipefail
: >"$$COVERAGE_DIR/builds.txt"
: >"$$COVERAGE_DIR/runs.txt"
while read -r name filelist top seed rest; do
  case "$$name" in ""|\#*|known:*) continue ;; esac
  [[ $$name =~ $$PATTERN ]] || continue
  options=() plusargs=()
  for word in $${rest:-}; do
    case $$word in
      -G*=* | *.c) options+=("$$word") ;;
      +*) plusargs+=("$$word") ;;
      random-init=*/*) setting=$${word#random-init=}; seed=$${setting%%/*} ;;
      *) echo "error: unknown word '$$word' on the line of $$name" >&2; exit 1 ;;
    esac
  done
  key="$$filelist $$top $${options[*]}"
  build=$$COVERAGE_DIR/builds/$$top-$$(md5sum <<<"$$key" | cut -c1-8)
  if ! grep -q "^$$build " "$$COVERAGE_DIR/builds.txt"; then
    mkdir -p "$$build"
    echo "$$build $$key" >>"$$COVERAGE_DIR/builds.txt"
  fi
  echo "$$name $$build $$seed $${plusargs[*]}" >>"$$COVERAGE_DIR/runs.txt"
done <"$$TEST_LIST"
# Start the builds with the most runs first, the top level among them
while read -r build rest; do
  echo "$$(grep -c " $$build " "$$COVERAGE_DIR/runs.txt") $$build $$rest"
done <"$$COVERAGE_DIR/builds.txt" | sort -s -k1,1nr | cut -d' ' -f2- >"$$COVERAGE_DIR/builds.sorted"
mv "$$COVERAGE_DIR/builds.sorted" "$$COVERAGE_DIR/builds.txt"
endef
export coverage_plan

# Cover points of the bound checkers, summed over instances
define coverage_cover_points
/^C '/ {
  record = $$0
  count = record; sub(/^.*' /, "", count)
  if (record !~ /\001t\002user/) next
  file = record; sub(/^.*\001f\002/, "", file); sub(/\001.*$$/, "", file)
  if (file !~ /(^|\/)rtl\/(common\/)?chk\//) next
  line = record; sub(/^.*\001l\002/, "", line); sub(/\001.*$$/, "", line)
  name = record; sub(/^.*\001o\002/, "", name); sub(/\001.*$$/, "", name)
  key = file ":" line " " name
  if (!(key in total)) order[++points] = key
  total[key] += count
}
END {
  for (point = 1; point <= points; point++)
    printf "%s %s %d\n", (total[order[point]] > 0 ? "hit" : "not-hit"), order[point], total[order[point]]
}
endef
export coverage_cover_points

# Line and branch figures of rtl/ from the merged data, less the exclusions
define coverage_report
BEGIN { FS = " [|] " }
FNR == 1 { part++ }
part == 1 {
  if ($$0 ~ /^[ \t]*(#|$$)/) next
  for (column = 1; column <= 3; column++) gsub(/^[ \t]+|[ \t]+$$/, "", $$column)
  if ($$3 == "") { print "error: exclusion without a reason: " $$0 > "/dev/stderr"; bad = 1; next }
  rules++; rule_file[rules] = $$1; rule_text[rules] = $$2; rule_hits[rules] = 0
  next
}
part == 2 {
  split($$0, field, ":")
  if (field[1] == "SF") {
    file = substr($$0, 4); sub(/^.*\/main\//, "", file); sub(/^\.\//, "", file)
    keep = (file ~ /^rtl\// && file !~ /(^|\/)chk\//)
    if (keep && !(file in seen)) {
      seen[file] = 1; files[++nfiles] = file
      line_number = 0
      while ((getline text < file) > 0) {
        line_number++
        for (rule = 1; rule <= rules; rule++)
          if (rule_file[rule] == file && text ~ rule_text[rule]) { excluded[file, line_number] = 1; rule_hits[rule]++ }
      }
      close(file)
    }
    next
  }
  if (!keep) next
  if (field[1] == "DA") {
    split(substr($$0, 4), value, ",")
    if ((file, value[1]) in excluded) { skipped++; next }
    if ((file, value[1]) in line_seen) { if (value[2] > 0 && !line_hit[file, value[1]]) { line_hit[file, value[1]] = 1; lines_hit[file]++ } ; next }
    line_seen[file, value[1]] = 1; lines[file]++
    if (value[2] > 0) { line_hit[file, value[1]] = 1; lines_hit[file]++ }
    else missed[file] = missed[file] " " value[1]
  }
  if (field[1] == "BRDA") {
    split(substr($$0, 6), value, ",")
    if ((file, value[1]) in excluded) { skipped++; next }
    branch = file SUBSEP value[1] SUBSEP value[2] SUBSEP value[3]
    if (!(branch in branch_seen)) { branch_seen[branch] = 1; branches[file]++ }
    if (value[4] != "-" && value[4] > 0 && !(branch in branch_hit)) { branch_hit[branch] = 1; branches_hit[file]++ }
  }
}
END {
  for (rule = 1; rule <= rules; rule++)
    if (!rule_hits[rule]) { print "error: exclusion matches no line: " rule_file[rule] " | " rule_text[rule] > "/dev/stderr"; bad = 1 }
  printf "%-36s %16s %16s\n", "file", "lines", "branches"
  for (index_ = 1; index_ <= nfiles; index_++) {
    file = files[index_]
    total_lines += lines[file]; total_lines_hit += lines_hit[file]
    total_branches += branches[file]; total_branches_hit += branches_hit[file]
    printf "%-36s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", file, lines_hit[file], lines[file], \
      lines[file] ? 100 * lines_hit[file] / lines[file] : 100, branches_hit[file], branches[file], \
      branches[file] ? 100 * branches_hit[file] / branches[file] : 100 > "/dev/stdout"
    if (missed[file] != "") print file ":" missed[file] > UNCOVERED
  }
  line_percent = total_lines ? 100 * total_lines_hit / total_lines : 0
  branch_percent = total_branches ? 100 * total_branches_hit / total_branches : 0
  printf "%-36s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", "total", total_lines_hit, total_lines, line_percent, \
    total_branches_hit, total_branches, branch_percent
  printf "excluded records: %d, from %d exclusions\n", skipped, rules
  if (!total_lines) { print "error: no rtl lines in the coverage data" > "/dev/stderr"; exit 1 }
  if (!total_branches) { print "error: no rtl branches in the coverage data" > "/dev/stderr"; exit 1 }
  if (line_percent < TARGET || branch_percent < TARGET) {
    printf "error: rtl coverage below %d%% (lines %.1f%%, branches %.1f%%)\n", TARGET, line_percent, branch_percent > "/dev/stderr"
    exit 1
  }
  if (bad) exit 1
}
endef
export coverage_report

coverage:
	@rm -rf $(COVERAGE_DIR)/runs $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/*.txt $(COVERAGE_DIR)/*.dat \
	  $(COVERAGE_DIR)/coverage.info
	@mkdir -p $(COVERAGE_DIR)/builds $(COVERAGE_DIR)/runs
	@COVERAGE_DIR=$(COVERAGE_DIR) TEST_LIST=$(TEST_LIST) PATTERN='$(or $(TESTS),$(COVERAGE_TESTS))' \
	  bash -c "$$coverage_plan"
	@if [[ ! -s $(COVERAGE_DIR)/runs.txt ]]; then echo "error: no test selected" >&2; exit 1; fi
	@echo "coverage: $$(wc -l <$(COVERAGE_DIR)/builds.txt) builds, $$(wc -l <$(COVERAGE_DIR)/runs.txt) runs"
	@start=$$SECONDS; VERILATOR=$(VERILATOR) BUILD_JOBS=$(COVERAGE_BUILD_JOBS) CONFIG=$(COVERAGE_CONFIG) \
	  xargs -r -d '\n' -n 1 -P $$(( ($(JOBS) + $(COVERAGE_BUILD_JOBS) - 1) / $(COVERAGE_BUILD_JOBS) )) \
	  bash -c 'read -r -a words <<<"$$1"; bash -c "$$coverage_build" build "$${words[@]}"' coverage \
	  <$(COVERAGE_DIR)/builds.txt | tee $(COVERAGE_DIR)/build_results.txt; \
	  echo "coverage: builds took $$((SECONDS - start))s"
	@start=$$SECONDS; COVERAGE_DIR=$(COVERAGE_DIR) \
	  xargs -r -d '\n' -n 1 -P $(JOBS) \
	  bash -c 'read -r -a words <<<"$$1"; bash -c "$$coverage_run" run "$${words[@]}"' coverage \
	  <$(COVERAGE_DIR)/runs.txt | tee $(COVERAGE_DIR)/run_results.txt; \
	  echo "coverage: runs took $$((SECONDS - start))s"
	@passed=$$(grep -c '^PASS' $(COVERAGE_DIR)/run_results.txt || true); \
	  failed=$$(cat $(COVERAGE_DIR)/build_results.txt $(COVERAGE_DIR)/run_results.txt | \
	    grep -c '^FAIL' || true); \
	  echo "coverage: $$passed passed, $$failed failed"; \
	  if [[ $$failed -ne 0 ]]; then echo "error: coverage builds or runs failed" >&2; exit 1; fi
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/runs/*/coverage.dat
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.dat
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat >/dev/null
	@awk "$$coverage_cover_points" $(COVERAGE_DIR)/merged.dat >$(COVERAGE_DIR)/cover_points.txt
	@echo "cover points: $$(grep -c '^hit' $(COVERAGE_DIR)/cover_points.txt || true) hit," \
	  "$$(grep -c '^not-hit' $(COVERAGE_DIR)/cover_points.txt || true) not hit" \
	  "(listed in $(COVERAGE_DIR)/cover_points.txt)"
	@grep '^not-hit' $(COVERAGE_DIR)/cover_points.txt | sed 's/^/  /' || true
	@awk -v TARGET=$(COVERAGE_TARGET) -v UNCOVERED=$(COVERAGE_DIR)/uncovered_lines.txt \
	  "$$coverage_report" $(COVERAGE_EXCLUSIONS) $(COVERAGE_DIR)/coverage.info | \
	  tee $(COVERAGE_DIR)/summary.txt

# Formal proofs: every task of every formal/*.sby, each within FORMAL_TIMEOUT seconds
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

formal:
	@rm -rf $(FORMAL_DIR)
	SBY=$(SBY) formal/run.sh --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) --out $(FORMAL_DIR) \
	  $(if $(FORMAL_TASKS),--tasks '$(FORMAL_TASKS)')

# Synthesis and timing of the whole design (SYNTH_TOP=unit for one unit)
synth: | require-design
	@$(synth_run)

# Mutants of the enabled units, each on a copy of the RTL
MUTANT_TABLE ?= dv/mutants/mutants.rst
MUTANT_TIMEOUT ?= 300
MUTANT_FLAGS ?=

mutants:
	SIMULATOR=$(SIMULATOR) dv/mutants/run.py --table $(MUTANT_TABLE) \
	  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --out $(BUILD)/mutants $(MUTANT_FLAGS)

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

# Top-level test and reset from unknown state on the synthesized netlist
gatesim: | require-design
	@bash -c "$$gatesim_run"

clean:
	rm -rf $(BUILD)
