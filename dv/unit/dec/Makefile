REPO := $(abspath ../../..)
BUILD_R ?= 1
SEED ?= 1

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_dec
COCOTB_TEST_MODULES = test_dec
SIM_BUILD = $(REPO)/build/dec/sim_r$(BUILD_R)

FILE_LISTS = rtl/common/files.f rtl/dec/files.f dv/checkers/dec.f
VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
VERILOG_SOURCES = $(addprefix $(REPO)/,$(shell cd $(REPO) && cat $(FILE_LISTS)))

EXTRA_ARGS += --assert --x-assign unique --x-initial unique -GBUILD_R=$(BUILD_R)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))

export BUILD_R
export SEED

# Both builds run by default. Build D leaves its results in the build folder,
# and build R writes results.xml here.
.DEFAULT_GOAL := regress

include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: regress
regress:
	$(MAKE) sim BUILD_R=0 COCOTB_RESULTS_FILE=$(REPO)/build/dec/results_d.xml
	$(MAKE) sim BUILD_R=1 COCOTB_RESULTS_FILE=$(CURDIR)/results.xml
