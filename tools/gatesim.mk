# Gate-level simulation of the synthesized netlist on Poppy
GATESIM_DIR = $(BUILD)/gatesim
GATESIM_TEST ?= smoke
GATESIM_TIMEOUT ?= 3600
GATESIM_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELLS := $(addprefix $(GATESIM_CELL_DIR)/, asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# Run one netlist simulation: name, then the words of the simulator
define gatesim_one
set -uo pipefail
name=$$1
shift
log=$(GATESIM_DIR)/$$name.log
start=$$SECONDS
echo "gatesim: $$name, log in $$log"
timeout --kill-after=10 $(GATESIM_TIMEOUT) poppy sim --timescale 1ns/1ps -nospecify "$$@" >"$$log" 2>&1
status=$$?
if [[ $$status -eq 0 ]] && grep -q '^TEST PASSED' "$$log" &&
    ! grep -q -E '^(ERROR|FATAL):|^%(Error|Fatal)|TEST FAILED|Assertion failed|AssertFail' "$$log"; then
  echo "PASS $$name ($$((SECONDS - start)) s)"
else
  echo "FAIL $$name (exit $$status after $$((SECONDS - start)) s)"
  grep -m 5 -E '^(ERROR|FATAL):|^%(Error|Fatal)|error|TEST FAILED' "$$log" | sed 's/^/  /'
  exit 1
fi
endef
export gatesim_one

# Synthesize the whole design, then run the top-level test and the reset check on it
define gatesim_run
set -euo pipefail
mkdir -p $(GATESIM_DIR)
$(synth_run)
netlist=$(SYNTH_OUT)/$(TOP).v
read -r name filelist top seed words < <(grep -E '^$(GATESIM_TEST)[[:space:]]' $(TEST_LIST)) ||
  { echo "gatesim: $(TEST_LIST) has no line $(GATESIM_TEST)" >&2; exit 1; }
grep -v -e '^-f rtl/' "$$filelist" >$(GATESIM_DIR)/bench.f
status=0
bash -c "$$gatesim_one" gatesim $(GATESIM_TEST) rtl/chx_pkg.sv $(GATESIM_CELLS) "$$netlist" \
  -f $(GATESIM_DIR)/bench.f --top "$$top" --seed "$$seed" $$words || status=1
bash -c "$$gatesim_one" gatesim reset_x rtl/chx_pkg.sv $(GATESIM_CELLS) "$$netlist" \
  -f $(MACROS_F) dv/tb/tb_reset_x.sv --top tb_reset_x --seed 1 || status=1
exit $$status
endef
export gatesim_run
