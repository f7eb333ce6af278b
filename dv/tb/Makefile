REPO := $(abspath ../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_top
SIM_BUILD ?= sim_build

BUILD_R ?= 0
LANES ?= 96
SEED ?= 7
PRS_LONG ?= 0
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 2400
SUITE_RESULTS ?= results.xml

# Under a parent make -j the jobserver sets the parallelism, else JOBS does
PARALLEL := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(JOBS))

comma := ,
empty :=
space := $(empty) $(empty)

# SOURCE_ROOT may name a copy of the tree, so a run is not rebuilt while files
# change. By default sources are named relative to this folder, so that a copy
# of the tree generates the same C++ and its objects come from the compiler
# cache.
SOURCE_ROOT ?= ../..
RTL_LISTS := $(SOURCE_ROOT)/rtl/prs_top.f
CHECKER_LISTS := $(shell python3 flist.py checkers $(SOURCE_ROOT) $(RTL_LISTS))
VERILOG_SOURCES := $(shell python3 flist.py sources $(SOURCE_ROOT) $(RTL_LISTS) $(CHECKER_LISTS))
VERILOG_INCLUDE_DIRS := $(shell python3 flist.py incdirs $(SOURCE_ROOT) $(RTL_LISTS) $(CHECKER_LISTS))

# make lint runs Verilator -Wall on the same RTL and checkers, so the
# simulation build leaves lint and style warnings to it.
COMPILE_ARGS += -GBUILD_R=$(BUILD_R) -GLANES=$(LANES)
COMPILE_ARGS += --assert --x-assign unique --x-initial unique
COMPILE_ARGS += -Wno-lint -Wno-style
# Smaller files and functions halve the C++ compile time of the whole block
COMPILE_ARGS += --output-split 5000 --output-split-cfuncs 2000

# VPI sees the ports and only the internal signals the tests use. cocotb's
# --public-flat-rw is taken out below, because with every signal writable
# Verilator evaluates most of the logic again on each call from the
# testbench, and the model compiled and ran about 2.5 times slower. A test
# that touches another internal signal adds it here as module:signal.
VPI_SIGNALS := prs_top:* prs_sync_rst:sync prs_lut:prs_lut_rd_valid_s1
VPI_CONFIG := $(SIM_BUILD)/vpi.vlt
CUSTOM_COMPILE_DEPS += $(VPI_CONFIG)

BUILD_ARGS += $(PARALLEL)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)

# RTL_COVERAGE=1 builds the model with line, branch and cover-property counters,
# and each test writes its data beside its result. Give such a model its own
# SIM_BUILD, because a model is not rebuilt when only the flags change.
RTL_COVERAGE ?= 0
ifeq ($(RTL_COVERAGE),1)
# The counters make a checker's function calls look like side effects inside
# assertions, which Verilator warns about.
COMPILE_ARGS += --coverage-line --coverage-user -Wno-SIDEEFFECT
SIM_ARGS += +verilator+coverage+file+$(RESULTS_DIR)/$*.dat
endif

export PYTHONPATH := $(REPO)/dv/model:$(CURDIR):$(PYTHONPATH)
export COCOTB_RANDOM_SEED ?= $(SEED)
export PRS_LONG

# TEST MODULES
# Every test_*.py here joins the suite. Modules named test_build_r* need a
# build R model.
MODULES := $(basename $(sort $(wildcard test_*.py)))
ifeq ($(BUILD_R),0)
MODULES := $(filter-out test_build_r%,$(MODULES))
endif
COCOTB_TEST_MODULES ?= $(subst $(space),$(comma),$(strip $(MODULES)))
MODULES := $(subst $(comma),$(space),$(COCOTB_TEST_MODULES))

tests_in = $(shell sed -n 's/^async def \(test_[a-z0-9_]*\)(dut).*/\1/p' $(1).py)
$(foreach module,$(MODULES),$(eval TESTS_$(module) := $(call tests_in,$(module))))
module_of = $(firstword $(foreach module,$(MODULES),$(if $(filter $(1),$(TESTS_$(module))),$(module))))

TESTS := $(foreach module,$(MODULES),$(TESTS_$(module)))
ifneq ($(PRS_LONG),1)
TESTS := $(filter-out test_long_%,$(TESTS))
endif

# The longest tests start first, so that none of them is left to run alone at
# the end of a parallel suite
LONGEST := test_random_jobs test_target_packing_change test_target_batch8 test_r_n_65536 test_r_n_32768 test_worst_accumulator \
  test_r_k_32768 test_r_worst_accumulator test_batch_limits test_n_32768 test_n_65536 test_scratchpad_wait \
  test_error_fields_a test_error_fields_b test_error_fields_c test_target_port_busy test_r_random_mix \
  test_group_k_32768_array_idle test_port_engine_idle test_error_slverr_each_access test_error_decerr_each_access
RUN_ORDER := $(foreach test,$(LONGEST),$(filter $(test),$(TESTS))) $(filter-out $(LONGEST),$(TESTS))
DUPLICATES := $(sort $(foreach test,$(TESTS),$(if $(filter-out 1,$(words $(filter $(test),$(TESTS)))),$(test))))
ifneq ($(DUPLICATES),)
$(error tests defined in more than one module: $(DUPLICATES))
endif

RESULTS_DIR ?= $(SIM_BUILD)/results
RESULT_FILES := $(addprefix $(RESULTS_DIR)/,$(addsuffix .xml,$(RUN_ORDER)))

# SUITE
# The model is built once. A failed assertion stops the simulator, so each
# test then runs in its own simulator process and one failure cannot hide the
# tests after it.
.DEFAULT_GOAL := suite
.PHONY: suite model tests
suite: $(SIM_BUILD)/Vtop
	@rm -rf $(RESULTS_DIR) && mkdir -p $(RESULTS_DIR)
	@echo "dv/tb: BUILD_R=$(BUILD_R) LANES=$(LANES), $(words $(TESTS)) tests"
	@$(MAKE) --no-print-directory $(PARALLEL) tests
	python3 merge_results.py --known known_issues.txt --config BUILD_R=$(BUILD_R) LANES=$(LANES) \
	  --out $(SUITE_RESULTS) --tests "$(TESTS)" --dir $(RESULTS_DIR)

model: $(SIM_BUILD)/Vtop

tests: $(RESULT_FILES)

# The simulator's exit status is kept for the merge, because an assertion or
# the wall-clock limit leaves no results file.
$(RESULTS_DIR)/%.xml:
	@$(COCOTB_ENV) COCOTB_TEST_MODULES=$(call module_of,$*) COCOTB_TEST_FILTER='^$(call module_of,$*)\.$*$$' \
	  COCOTB_RESULTS_FILE=$@ timeout -k 10 $(TEST_TIMEOUT) $(SIM_BUILD)/Vtop $(SIM_ARGS) $(EXTRA_ARGS) \
	  $(COCOTB_PLUSARGS) > $(RESULTS_DIR)/$*.log 2>&1; echo $$? > $(RESULTS_DIR)/$*.rc

include $(REPO)/dv/vpi.mk

include $(shell cocotb-config --makefiles)/Makefile.sim

COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(VPI_CONFIG)
