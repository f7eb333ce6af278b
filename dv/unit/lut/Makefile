# Unit testbench of the lookup-accumulate array (cocotb on Verilator).

REPO        := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
LANES       ?= 96
BUILD_R     ?= 0
BUILD_DIR   ?= $(REPO)/build/lut/unit$(if $(filter-out 96,$(LANES)),_l$(LANES))$(if $(filter-out 0,$(BUILD_R)),_r$(BUILD_R))
SIM         := verilator
TOPLEVEL_LANG := verilog
SIM_BUILD   := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml

rtl_files = $(addprefix $(SOURCES)/,$(shell cat $(REPO)/$(1)))

VERILOG_SOURCES := $(call rtl_files,rtl/common/files.f) \
                   $(call rtl_files,rtl/lut/files.f) \
                   $(call rtl_files,dv/checkers/common.f) \
                   $(call rtl_files,dv/checkers/lut.f)

COCOTB_TOPLEVEL     := prs_lut
COCOTB_TEST_MODULES := test_lut

EXTRA_ARGS += +incdir+$(SOURCES)/rtl/include -GLANES=$(LANES) -GBUILD_R=$(BUILD_R)
EXTRA_ARGS += $(CHECK_ARGS) $(NO_LINT_ARGS) $(SPLIT_ARGS)
export LANES BUILD_R

include ../unit.mk
