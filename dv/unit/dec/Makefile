REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
BUILD_R ?= 1
LANES ?= 96
SEED ?= 1
LANE_TAG := $(if $(filter-out 96,$(LANES)),_l$(LANES))

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_dec
COCOTB_TEST_MODULES = test_dec
BUILD_DIR ?= $(REPO)/build/dec
SIM_BUILD = $(BUILD_DIR)/sim_r$(BUILD_R)$(LANE_TAG)
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results_$(if $(filter 1,$(BUILD_R)),r,d)$(LANE_TAG).xml

FILE_LISTS = rtl/common/files.f rtl/dec/files.f dv/checkers/dec.f
VERILOG_INCLUDE_DIRS = $(SOURCES)/rtl/include
VERILOG_SOURCES = $(addprefix $(SOURCES)/,$(shell cd $(REPO) && cat $(FILE_LISTS)))

EXTRA_ARGS += $(SOURCES)/rtl/lint_waivers.vlt
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -GBUILD_R=$(BUILD_R) -GLANES=$(LANES)
EXTRA_ARGS += --output-split 5000 --output-split-cfuncs 2000
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
# Unit runs are short, so their C++ is compiled with light optimization
SIM_OPT ?= -O1
BUILD_ARGS += OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)

export BUILD_R
export LANES
export SEED
# The bench draws its drive points from cocotb's seed, which SEED sets
export COCOTB_RANDOM_SEED := $(SEED)

# Both builds run by default, each with its own model and results file
.DEFAULT_GOAL := regress

# VPI sees the ports of the top and only the internal signals the tests use.
# cocotb's --public-flat-rw is taken out below, because with every signal
# writable Verilator evaluates most of the logic again on each call from the
# testbench. A test that touches another internal signal adds it here as
# module:signal.
TOP_PORTS := $(shell sed -nE 's/^ *(input|output) [^;]*[] ]([a-z_0-9]+);.*/\2/p' $(SOURCES)/rtl/dec/prs_dec.v)
ifeq ($(TOP_PORTS),)
$(error no ports found in rtl/dec/prs_dec.v)
endif
VPI_SIGNALS := $(addprefix prs_dec:,$(TOP_PORTS)) \
               prs_dec:cur_slot prs_dec:cur_valid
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

# The file is replaced only when the list changed, so the model is rebuilt
# then and not after other edits of this file.
.PHONY: vpi-config
$(VPI_CONFIG): vpi-config | $(SIM_BUILD)
	@printf '`verilator_config\n' > $@.new
	@$(foreach signal,$(VPI_SIGNALS),printf 'public_flat_rw -module "%s" -var "%s"\n' \
	  '$(word 1,$(subst :, ,$(signal)))' '$(word 2,$(subst :, ,$(signal)))' >> $@.new;)
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# Set for the Verilator step only, so that a make called from this one does
# not inherit the file of this build.
$(SIM_BUILD)/Vtop.mk: COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(VPI_CONFIG)

.PHONY: regress
regress:
	$(MAKE) sim BUILD_R=0
	$(MAKE) sim BUILD_R=1
