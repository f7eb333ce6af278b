REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
SIM ?= verilator
TOPLEVEL_LANG ?= verilog
TOPLEVEL := prs_dq
COCOTB_TEST_MODULES := test_dq
SEED ?= 7
REGRESS_BUILDS := $(or $(BUILD_R),0 1)
BUILD_R ?= 0
LANES ?= 96
export BUILD_R LANES
PYTHON ?= python3

# RTL_ROOT points at a copy of the tree to run a planted fault against this bench.
RTL_ROOT ?= $(SOURCES)
# The folders are set here and not taken from the environment, because the
# cocotb makefiles export SIM_BUILD and the results file to the inner makes.
BUILD_DIR ?= $(REPO)/build/dq
SIM_BUILD = $(BUILD_DIR)/sim_build_r$(BUILD_R)_l$(LANES)
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results_r$(BUILD_R)_l$(LANES).xml
VERILOG_SOURCES := $(addprefix $(RTL_ROOT)/,$(shell cat $(REPO)/rtl/common/files.f)) \
                   $(addprefix $(RTL_ROOT)/,$(shell cat $(REPO)/rtl/dq/files.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/common.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/dq.f))

EXTRA_ARGS += $(SOURCES)/rtl/lint_waivers.vlt
EXTRA_ARGS += +incdir+$(RTL_ROOT)/rtl/include $(CHECK_ARGS) -GBUILD_R=$(BUILD_R) -GLANES=$(LANES)
EXTRA_ARGS += $(SPLIT_ARGS)

# The model check and then the build BUILD_R names, or both builds when it is
# not given, run by default at the width LANES names. Each build has its own
# results file, and the first failure stops the run.
.DEFAULT_GOAL := regress

# Internal signals the tests use
VPI_SIGNALS := prs_dq:bd_pop prs_dq:bd_count prs_dq:claimed prs_dq:commits prs_dq:half_state \
               prs_dq:issue_half prs_dq:pass_count prs_dq:sc_beat prs_dq:tc_pr_ptr prs_dq:tc_sc_ptr \
               prs_dq:tc_wr_ptr prs_dq:write_half prs_dq:writer_active \
               prs_dq_write:aw_busy prs_dq_write:aw_token prs_dq_write:aw_valid prs_dq_write:beat_held \
               prs_dq_write:out_count prs_dq_write:rd_beat prs_dq_write:rd_busy prs_dq_write:rd_phase \
               prs_dq_write:rd_token prs_dq_write:w_bursts prs_dq_write:w_valid \
               prs_dq_issue:f0_end prs_dq_issue:f0_valid prs_dq_issue:ret_busy prs_dq_issue:ret_due

include ../unit.mk

.PHONY: regress model
model:
	$(PYTHON) -m pytest -q -p no:cacheprovider test_dq_model.py

regress: model
	for build in $(REGRESS_BUILDS); do $(MAKE) sim BUILD_R=$$build || exit 1; done
