SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
REPO            := $(abspath ../../..)
TOPLEVEL        := prs_wf
COCOTB_TEST_MODULES := test_wf
SEED            ?= 1
SIM_BUILD       ?= $(REPO)/build/wf/sim_build

VERILOG_SOURCES := $(REPO)/rtl/common/prs_fifo.v \
                   $(REPO)/rtl/common/prs_clk_gate.v \
                   $(REPO)/rtl/common/prs_ram_sp.v \
                   $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/wf/files.f)) \
                   $(REPO)/dv/checkers/prs_fifo_chk.sv \
                   $(addprefix $(REPO)/,$(shell cat $(REPO)/dv/checkers/wf.f))

# make lint runs Verilator -Wall on these files, so the simulation build leaves
# lint and style warnings to it.
EXTRA_ARGS      += +incdir+$(REPO)/rtl/include --assert --x-assign unique --x-initial unique \
                   -Wno-lint -Wno-style
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
PLUSARGS        += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export RANDOM_SEED := $(SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
