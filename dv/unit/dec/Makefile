REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
# The default goal runs the build BUILD_R names, or both when it is not given
REGRESS_BUILDS := $(or $(BUILD_R),0 1)
BUILD_R ?= 1
LANES ?= 96
LANE_TAG := $(if $(filter-out 96,$(LANES)),_l$(LANES))

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_dec
COCOTB_TEST_MODULES = test_dec
BUILD_DIR ?= $(REPO)/build/dec
SIM_BUILD = $(BUILD_DIR)/sim_r$(BUILD_R)$(LANE_TAG)
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results_$(if $(filter 1,$(BUILD_R)),r,d)$(LANE_TAG).xml

FILE_LISTS = rtl/common/files.f rtl/dec/files.f dv/checkers/dec.f
VERILOG_INCLUDE_DIRS = $(SOURCES)/rtl/include
VERILOG_SOURCES = $(addprefix $(SOURCES)/,$(shell cd $(REPO) && cat $(FILE_LISTS)))

EXTRA_ARGS += $(SOURCES)/rtl/lint_waivers.vlt
EXTRA_ARGS += $(CHECK_ARGS) -GBUILD_R=$(BUILD_R) -GLANES=$(LANES)
EXTRA_ARGS += $(SPLIT_ARGS)

export BUILD_R
export LANES

# Each build has its own model and results file
.DEFAULT_GOAL := regress

# Internal signals the tests use
VPI_SIGNALS := prs_dec:cur_slot prs_dec:cur_valid

include ../unit.mk

# Exported after the include, because an export ahead of the default would
# leave SEED empty
export SEED

.PHONY: regress
regress:
	for build in $(REGRESS_BUILDS); do $(MAKE) sim BUILD_R=$$build || exit 1; done
