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
SEED        ?= 1

rtl_files = $(addprefix $(SOURCES)/,$(shell cat $(REPO)/$(1)))

VERILOG_SOURCES := $(call rtl_files,rtl/common/files.f) \
                   $(call rtl_files,rtl/lut/files.f) \
                   $(call rtl_files,dv/checkers/common.f) \
                   $(call rtl_files,dv/checkers/lut.f)

COCOTB_TOPLEVEL     := prs_lut
COCOTB_TEST_MODULES := test_lut

EXTRA_ARGS += +incdir+$(SOURCES)/rtl/include
EXTRA_ARGS += -GLANES=$(LANES) -GBUILD_R=$(BUILD_R)
EXTRA_ARGS += --assert --x-assign unique --x-initial unique
# make lint runs Verilator -Wall on these files, so the simulation build leaves
# lint and style warnings to it.
EXTRA_ARGS += -Wno-lint -Wno-style
EXTRA_ARGS += --output-split 5000 --output-split-cfuncs 2000
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
# Unit runs are short, so their C++ is compiled with light optimization
SIM_OPT ?= -O1
BUILD_ARGS += OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export COCOTB_RANDOM_SEED := $(SEED)
export LANES BUILD_R

include $(shell cocotb-config --makefiles)/Makefile.sim
