REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_act
COCOTB_TEST_MODULES = test_act
LANES ?= 96
BUILD_DIR ?= $(REPO)/build/act
SIM_BUILD = $(BUILD_DIR)/sim_build$(if $(filter-out 96,$(LANES)),_l$(LANES))
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results$(if $(filter-out 96,$(LANES)),_l$(LANES)).xml
export LANES

SOURCE_LISTS = rtl/common/files.f rtl/act/files.f dv/checkers/common.f dv/checkers/act.f
VERILOG_SOURCES = $(addprefix $(SOURCES)/,$(shell cd $(REPO) && cat $(SOURCE_LISTS)))

COMPILE_ARGS += -I$(SOURCES)/rtl/include $(CHECK_ARGS) $(NO_LINT_ARGS)
COMPILE_ARGS += -GBUILD_R=1 -GLANES=$(LANES) $(SPLIT_ARGS)

include ../unit.mk
