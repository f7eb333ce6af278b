REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
SIM ?= verilator
TOPLEVEL_LANG ?= verilog
TOPLEVEL := prs_dq
COCOTB_TEST_MODULES := test_dq
SEED ?= 7
export COCOTB_RANDOM_SEED := $(SEED)
BUILD_R ?= 0
LANES ?= 96
export BUILD_R LANES
PYTHON ?= python3

# RTL_ROOT points at a copy of the tree to run a planted fault against this bench.
RTL_ROOT ?= $(SOURCES)
SIM_BUILD ?= $(REPO)/build/dq/sim_build_r$(BUILD_R)_l$(LANES)
VERILOG_SOURCES := $(addprefix $(RTL_ROOT)/,$(shell cat $(REPO)/rtl/common/files.f)) \
                   $(addprefix $(RTL_ROOT)/,$(shell cat $(REPO)/rtl/dq/files.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/common.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/dq.f))

EXTRA_ARGS += $(SOURCES)/rtl/lint_waivers.vlt
EXTRA_ARGS += +incdir+$(RTL_ROOT)/rtl/include --assert --x-assign unique --x-initial unique \
              -GBUILD_R=$(BUILD_R) -GLANES=$(LANES)
EXTRA_ARGS += --output-split 5000 --output-split-cfuncs 2000
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
# Unit runs are short, so their C++ is compiled with light optimization
SIM_OPT ?= -O1
BUILD_ARGS += OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)

# The model check and both builds run by default at the width LANES names,
# each build with its own results file, and the first failure stops the run.
.DEFAULT_GOAL := regress

include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: regress model
model:
	$(PYTHON) -m pytest -q -p no:cacheprovider test_dq_model.py

# The build folder is named here, because the cocotb makefiles export
# SIM_BUILD, so the inner make would otherwise inherit the outer build's.
regress: model
	$(MAKE) sim BUILD_R=0 SIM_BUILD=$(REPO)/build/dq/sim_build_r0_l$(LANES) \
	  COCOTB_RESULTS_FILE=$(REPO)/build/dq/results_r0_l$(LANES).xml
	$(MAKE) sim BUILD_R=1 SIM_BUILD=$(REPO)/build/dq/sim_build_r1_l$(LANES) \
	  COCOTB_RESULTS_FILE=$(REPO)/build/dq/results_r1_l$(LANES).xml
