REPO := $(abspath ../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_top
COCOTB_TEST_MODULES = test_top
SIM_BUILD ?= sim_build

BUILD_R ?= 0
LANES ?= 96
SEED ?= 7
PRS_LONG ?= 0

# SOURCE_ROOT may name a copy of the tree, so a run is not rebuilt while files change
SOURCE_ROOT ?= $(REPO)
RTL_LISTS := $(SOURCE_ROOT)/rtl/prs_top.f
CHECKER_LISTS := $(sort $(wildcard $(SOURCE_ROOT)/dv/checkers/*.f))
VERILOG_SOURCES := $(shell python3 flist.py sources $(SOURCE_ROOT) $(RTL_LISTS) $(CHECKER_LISTS))
VERILOG_INCLUDE_DIRS := $(shell python3 flist.py incdirs $(SOURCE_ROOT) $(RTL_LISTS) $(CHECKER_LISTS))

COMPILE_ARGS += -GBUILD_R=$(BUILD_R) -GLANES=$(LANES)
COMPILE_ARGS += --assert --x-assign unique --x-initial unique
COMPILE_ARGS += -Wno-fatal -Wno-lint -Wno-style
BUILD_ARGS += -j2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)

export PYTHONPATH := $(REPO)/dv/model:$(CURDIR):$(PYTHONPATH)
export COCOTB_RANDOM_SEED ?= $(SEED)
export PRS_LONG

# A failed assertion stops the simulator, so each test runs alone and one
# failure cannot hide the tests after it.
TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\)(dut).*/\1/p' test_top.py)
ifneq ($(PRS_LONG),1)
TESTS := $(filter-out test_long_%,$(TESTS))
endif
RESULTS_DIR := $(SIM_BUILD)/results

.PHONY: suite
suite: $(SIM_BUILD)/Vtop
	@rm -rf $(RESULTS_DIR) && mkdir -p $(RESULTS_DIR)
	@for test in $(TESTS); do \
	  $(MAKE) --no-print-directory COCOTB_TEST_FILTER="\.$$test\$$" \
	    COCOTB_RESULTS_FILE=$(RESULTS_DIR)/$$test.xml $(RESULTS_DIR)/$$test.xml \
	    > $(RESULTS_DIR)/$$test.log 2>&1 || true; \
	done
	python3 merge_results.py --known known_issues.txt --out results.xml --tests "$(TESTS)" \
	  $(addprefix $(RESULTS_DIR)/,$(addsuffix .xml,$(TESTS)))

include $(shell cocotb-config --makefiles)/Makefile.sim
