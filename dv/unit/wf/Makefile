SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
REPO            := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES         := ../../..
TOPLEVEL        := prs_wf
COCOTB_TEST_MODULES := test_wf
SEED            ?= 1
SIM_BUILD       ?= $(REPO)/build/wf/sim_build

VERILOG_SOURCES := $(addprefix $(SOURCES)/,$(shell cat $(REPO)/rtl/common/files.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/rtl/wf/files.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/common.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/wf.f))

# make lint runs Verilator -Wall on these files, so the simulation build leaves
# lint and style warnings to it.
EXTRA_ARGS      += +incdir+$(SOURCES)/rtl/include --assert --x-assign unique --x-initial unique \
                   -Wno-lint -Wno-style
EXTRA_ARGS      += --output-split 5000 --output-split-cfuncs 2000
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
# Unit runs are short, so their C++ is compiled with light optimization
SIM_OPT ?= -O1
BUILD_ARGS += OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)
PLUSARGS        += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export RANDOM_SEED := $(SEED)
# The bench draws its drive points from cocotb's seed, which SEED sets
export COCOTB_RANDOM_SEED := $(SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
