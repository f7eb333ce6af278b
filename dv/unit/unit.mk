# SEED AND BUILD
SEED ?= 1
# Shared bench code (bench_clock.py) sits beside this file
export PYTHONPATH := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))):$(PYTHONPATH)
export COCOTB_RANDOM_SEED := $(SEED)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
# Unit runs are short, so their C++ is compiled with light optimization
SIM_OPT ?= -O1
BUILD_ARGS += OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)

# VERILATOR ARGUMENTS
# The units name these groups in their own argument lists, ahead of this
# file. Those lists are expanded when the rules run, so they must not be set
# with :=.
CHECK_ARGS := --assert --x-assign unique --x-initial unique
# make lint runs Verilator -Wall on these files, so the simulation build leaves
# lint and style warnings to it.
NO_LINT_ARGS := -Wno-lint -Wno-style
SPLIT_ARGS := --output-split 5000 --output-split-cfuncs 2000

# VPI SIGNALS
# VPI sees the ports of the top and only the internal signals the tests use.
# cocotb's --public-flat-rw is taken out below, because with every signal
# writable Verilator evaluates most of the logic again on each call from the
# testbench. A test that touches another internal signal adds it to
# VPI_SIGNALS in its unit's Makefile as module:signal.
TOP_MODULE := $(or $(COCOTB_TOPLEVEL),$(TOPLEVEL))
TOP_FILE := $(filter %/$(TOP_MODULE).v,$(VERILOG_SOURCES))
TOP_PORTS := $(if $(TOP_FILE),$(shell sed -nE 's/^ *(input|output) [^;]*[] ]([a-z_0-9]+);.*/\2/p' $(TOP_FILE)))
ifeq ($(TOP_PORTS),)
$(error no ports found in $(patsubst $(SOURCES)/%,%,$(or $(TOP_FILE),$(TOP_MODULE).v)))
endif
VPI_SIGNALS := $(addprefix $(TOP_MODULE):,$(TOP_PORTS)) $(VPI_SIGNALS)
VPI_CONFIG := $(SIM_BUILD)/vpi.vlt
CUSTOM_COMPILE_DEPS += $(VPI_CONFIG)

include $(shell cocotb-config --makefiles)/Makefile.sim

# RESULTS CHECK
# cocotb's check passes a run that recorded no test, so this one also fails
# on a test of the module that has no result or was skipped. The results file
# depends on cocotb's removal of the old one, so it is never up to date and is
# removed before the run. Under -j that removal otherwise ran beside make's
# look at the file, and the make passed without a run.
define check_results
    @$(PYTHON_BIN) $(REPO)/dv/check_results.py $(COCOTB_RESULTS_FILE) --modules $(COCOTB_TEST_MODULES)
endef
$(COCOTB_RESULTS_FILE): _rm_results

include $(REPO)/dv/vpi.mk

# Set for the Verilator step only, so that a make called from this one does
# not inherit the file of this build.
$(SIM_BUILD)/Vtop.mk: COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(VPI_CONFIG)
