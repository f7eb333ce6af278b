REPO := $(abspath ../../..)
SIM ?= verilator
TOPLEVEL_LANG ?= verilog
TOPLEVEL := prs_dq
COCOTB_TEST_MODULES := test_dq
SEED ?= 7
export COCOTB_RANDOM_SEED := $(SEED)
BUILD_R ?= 0
export BUILD_R

# RTL_ROOT points at a copy of the tree to run a planted fault against this bench.
RTL_ROOT ?= $(REPO)
SIM_BUILD ?= $(REPO)/build/dq/sim_build_r$(BUILD_R)
VERILOG_SOURCES := $(RTL_ROOT)/rtl/common/prs_fifo.v \
                   $(RTL_ROOT)/rtl/common/prs_ram_sp.v \
                   $(addprefix $(RTL_ROOT)/,$(shell cat $(REPO)/rtl/dq/files.f)) \
                   $(addprefix $(REPO)/,$(shell cat $(REPO)/dv/checkers/dq.f))

EXTRA_ARGS += +incdir+$(RTL_ROOT)/rtl/include --assert --x-assign unique --x-initial unique \
              -GBUILD_R=$(BUILD_R)
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
