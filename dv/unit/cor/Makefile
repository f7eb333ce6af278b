# Unit testbench of the correction unit (cocotb on Verilator).
# Without LANES both array widths run, each in its own build. A BUILD_DIR
# given then holds one subfolder per width.

REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..

ifeq ($(LANES),)

config_dir = $(if $(BUILD_DIR),BUILD_DIR=$(BUILD_DIR)/unit_l$(1))

.PHONY: all sim
all sim:
	$(MAKE) LANES=96 $(call config_dir,96)
	$(MAKE) LANES=24 $(call config_dir,24)

else

BUILD_DIR   ?= $(REPO)/build/cor/unit_l$(LANES)
SIM         := verilator
TOPLEVEL_LANG := verilog
SIM_BUILD   := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml

rtl_files = $(addprefix $(SOURCES)/,$(shell cat $(REPO)/$(1)))

VERILOG_SOURCES := $(call rtl_files,rtl/common/files.f) \
                   $(call rtl_files,rtl/cor/files.f) \
                   $(call rtl_files,dv/checkers/common.f) \
                   $(call rtl_files,dv/checkers/cor.f)

COCOTB_TOPLEVEL     := prs_cor
COCOTB_TEST_MODULES := test_cor

EXTRA_ARGS += +incdir+$(SOURCES)/rtl/include -GLANES=$(LANES)
EXTRA_ARGS += $(CHECK_ARGS) $(NO_LINT_ARGS) $(SPLIT_ARGS)
export LANES

include ../unit.mk

endif
