# Layout on laypnr under OpenROAD-flow-scripts, equivalence on eqcheck
PNR_UNITS ?= chx_data_array chx_host_if chx_ctrl chx_snoop_engine chx_evict_engine \
  chx_axi_port chx_tag_pipe chx_tracker
PNR_UNIT ?= chx_data_array
PNR_CONFIG := syn/config.mk
PNR_CHECK := syn/check_layout.py
PNR_CORES ?= 4
PNR_TARGET ?= finish
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)
PNR_EXE ?= /usr/local/bin/laypnr
EQ_BUDGET ?= 1800
PYTHON_EXE ?= python3
PNR_STAGE_TIMES = $(PYTHON_EXE) $(FLOW_HOME)/util/genElapsedTime.py -d "$$dir/logs/asap7/$$unit/base"

# One unit: synthesis with stages, the flow, the report check, then the proof
define pnr_unit
set -euo pipefail
unit=$(PNR_UNIT)
dir=$(abspath $(PNR_DIR))
results=$$dir/results/asap7/$$unit/base
mkdir -p "$$dir" "$$results"
echo "pnr: $$unit, synthesis with stages"
SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  $(SYNTH_SCRIPT) --top $$unit --filelist $(DESIGN_F) --sdc $(SYNTH_SDC) --out "$$dir/synth" \
  --threads $(PNR_CORES) --stages "$$dir/synth/stages" >"$$dir/synth.log" 2>&1 ||
  { tail -n 20 "$$dir/synth.log"; exit 1; }
sed -n 's/^cells /  cells /p' "$$dir/synth/summary.txt"

# Start the flow afresh, because make -o below hides changed inputs from it
rm -rf "$$dir/results" "$$dir/logs" "$$dir/reports" "$$dir/objects" "$$dir/eq"
mkdir -p "$$results"
cp "$$dir/synth/$$unit.v" "$$results/1_2_yosys.v"
cp $(SYNTH_SDC) "$$results/1_2_yosys.sdc"

echo "pnr: $$unit, layout to $(PNR_TARGET) on $(PNR_CORES) cores, log in $$dir/flow.log"
start=$$SECONDS
if ! make -C "$$dir" -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
    DESIGN_NAME=$$unit WORK_HOME="$$dir" OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
    SYNTH_NETLIST_FILES="$$results/1_2_yosys.v" \
    -o "$$results/1_2_yosys.v" -o "$$results/1_2_yosys.sdc" $(PNR_TARGET) 2>&1 |
    tee "$$dir/flow.log" | { grep --line-buffered -E '^Running .*, stage ' || true; } |
    while read -r line; do echo "pnr: $$unit, $$(date +%T) $${line##* }"; done; then
  echo "pnr: FAIL $$unit, the flow stopped after $$((SECONDS - start)) s"
  grep -E '^\[ERROR|^Error|Error:' "$$dir/flow.log" | tail -n 5 || tail -n 10 "$$dir/flow.log"
  $(PNR_STAGE_TIMES) || true
  exit 1
fi
echo "pnr: $$unit, flow done in $$((SECONDS - start)) s"

# Show the time and peak memory of every stage
$(PNR_STAGE_TIMES) | tee "$$dir/stages.txt"

# Prove the routed netlist against the RTL
status=0
EQ_CELL_LIBS='$(SYNTH_CELL_LIBS)' EQ_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' tools/eqcheck.sh \
  --top $$unit --filelist $(DESIGN_F) --netlist "$$results/6_final.v" \
  --stages "$$dir/synth/stages" --out "$$dir/eq" --budget $(EQ_BUDGET) || status=1

# Check the reports
$(PNR_CHECK) --unit $$unit --flow "$$dir" --equivalence "$$dir/eq/result.txt" \
  --summary "$$dir/summary.json" || status=1
exit $$status
endef
export pnr_unit

pnr_unit_run = bash -c "$$pnr_unit"

# Port timing of a finished layout, through the flow's run target on the router
PORT_LATENCY ?=
define pnr_timing
set -euo pipefail
unit=$(PNR_UNIT)
dir=$(abspath $(PNR_DIR))
results=$$dir/results/asap7/$$unit/base
report=$$dir/reports/asap7/$$unit/base/6_port_timing.rpt
for file in 6_final.odb 6_final.sdc 6_final.spef; do
  [[ -f $$results/$$file ]] || { echo "pnr-timing: FAIL $$unit, $$results/$$file is missing"; exit 1; }
done
rm -f "$$report"
latency='$(PORT_LATENCY)'
echo "pnr-timing: $$unit, port clock latency $${latency:-of the layout}"
PORT_LATENCY='$(PORT_LATENCY)' make --no-print-directory -C "$$dir" -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$$unit WORK_HOME="$$dir" \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) RUN_SCRIPT=$(abspath syn/port_timing.tcl) \
  RUN_LOG_NAME_STEM=6_port_timing run | grep --line-buffered -E '^port timing|^Error|^\[ERROR' || true

# The run target hides the router's exit status, so the report decides
[[ -s $$report ]] || { echo "pnr-timing: FAIL $$unit, no report, see $$dir/logs/asap7/$$unit/base/6_port_timing.log"; exit 1; }
echo "pnr-timing: $$unit, report in $$report"
endef
export pnr_timing

pnr_timing_run = bash -c "$$pnr_timing"
