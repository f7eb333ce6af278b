REPO := $(abspath ../..)

SIM = icarus
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_top
SIM_BUILD ?= $(REPO)/build/gate
TEST_TIMEOUT ?= 3600
SUITE_RESULTS ?= $(SIM_BUILD)/results.xml

# NETLIST AND MODELS
# The cell models are read where the platform keeps them. The SRAM macro
# model is our own, because the platform's ORs write data into the old word.
NETLIST ?= $(REPO)/build/synth_l24_r0/results/asap7/prs_top_l24_r0/base/1_2_yosys.v
CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
VERILOG_SOURCES := $(NETLIST) $(CURDIR)/fakeram7_256x256.v $(CELL_MODELS)

# The testbench waits 1 ps after an asynchronous reset edge
COCOTB_HDL_TIMEUNIT = 1ns
COCOTB_HDL_TIMEPRECISION = 1ps

export PYTHONPATH := $(REPO)/dv/model:$(REPO)/dv/tb:$(CURDIR):$(PYTHONPATH)
export COCOTB_RANDOM_SEED ?= 7

MODULE_NAME := test_gate
TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\)(dut).*/\1/p' $(MODULE_NAME).py)
RESULTS_DIR := $(SIM_BUILD)/results
RESULT_FILES := $(addprefix $(RESULTS_DIR)/,$(addsuffix .xml,$(TESTS)))

# SUITE
# The reset test needs a simulator that starts from X, so each test runs in
# its own simulator process. The tests are not in the known-issues list, so
# a failure fails the suite.
.DEFAULT_GOAL := suite
.PHONY: suite check-inputs tests
suite: check-inputs $(SIM_BUILD)/sim.vvp
	@rm -rf $(RESULTS_DIR) && mkdir -p $(RESULTS_DIR)
	@echo "dv/gate: $(words $(TESTS)) tests on $(NETLIST)"
	@$(MAKE) --no-print-directory tests
	python3 $(REPO)/dv/tb/merge_results.py --known /dev/null --out $(SUITE_RESULTS) --tests "$(TESTS)" \
	  --dir $(RESULTS_DIR)

check-inputs:
	@test -n "$(FLOW_HOME)" || { echo "dv/gate: FLOW_HOME is not set"; exit 1; }
	@test -s $(NETLIST) || { echo "dv/gate: no netlist at $(NETLIST) (make synth LANES=24)"; exit 1; }
	@for model in $(CELL_MODELS); do test -s $$model || { echo "dv/gate: $$model is missing"; exit 1; }; done
	@grep -q '^module ICGx1_ASAP7_75t_R\b' $(CELL_MODELS) || { echo "dv/gate: no ICGx1_ASAP7_75t_R model"; exit 1; }
	@command -v iverilog > /dev/null || { echo "dv/gate: iverilog is not installed"; exit 1; }

tests: $(RESULT_FILES)

$(RESULTS_DIR)/%.xml:
	@echo "dv/gate: $*"
	@$(COCOTB_ENV) COCOTB_TEST_MODULES=$(MODULE_NAME) COCOTB_TEST_FILTER='^$(MODULE_NAME)\.$*$$' \
	  COCOTB_RESULTS_FILE=$@ timeout -k 10 $(TEST_TIMEOUT) \
	  vvp -m $(shell python3 -m cocotb_tools.config --lib-entry vpi icarus) $(SIM_BUILD)/sim.vvp -none \
	  > $(RESULTS_DIR)/$*.log 2>&1; echo $$? > $(RESULTS_DIR)/$*.rc

include $(shell cocotb-config --makefiles)/Makefile.sim
