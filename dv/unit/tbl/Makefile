# Unit testbench of the table builder (cocotb on Verilator).
# Without LANES the model check, then the 96-lane build D, 24-lane build D
# and 96-lane build R models run, each in its own build. A BUILD_DIR given
# then holds one subfolder per model.

REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
PYTHON ?= python3

ifeq ($(LANES),)

config_dir = $(if $(BUILD_DIR),BUILD_DIR=$(BUILD_DIR)/unit_l$(1)_r$(2))

.PHONY: all sim model
all sim: model
	$(MAKE) LANES=96 BUILD_R=0 $(call config_dir,96,0)
	$(MAKE) LANES=24 BUILD_R=0 $(call config_dir,24,0)
	$(MAKE) LANES=96 BUILD_R=1 $(call config_dir,96,1)

model:
	$(PYTHON) -m pytest -q -p no:cacheprovider test_tbl_model.py

else

BUILD_R     ?= 0
BUILD_DIR   ?= $(REPO)/build/tbl/unit_l$(LANES)_r$(BUILD_R)
SIM         := verilator
TOPLEVEL_LANG := verilog
SIM_BUILD   := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml

rtl_files = $(addprefix $(SOURCES)/,$(shell cat $(REPO)/$(1)))

VERILOG_SOURCES := $(call rtl_files,rtl/tbl/files.f) \
                   $(call rtl_files,dv/checkers/tbl.f)

COCOTB_TOPLEVEL     := prs_tbl
COCOTB_TEST_MODULES := test_tbl

EXTRA_ARGS += +incdir+$(SOURCES)/rtl/include -GLANES=$(LANES) -GBUILD_R=$(BUILD_R)
EXTRA_ARGS += $(CHECK_ARGS) $(NO_LINT_ARGS) $(SPLIT_ARGS)
export LANES BUILD_R

include ../unit.mk

endif
