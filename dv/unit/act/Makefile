REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = prs_act
COCOTB_TEST_MODULES = test_act
LANES ?= 96
BUILD_DIR ?= $(REPO)/build/act
SIM_BUILD = $(BUILD_DIR)/sim_build$(if $(filter-out 96,$(LANES)),_l$(LANES))
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results$(if $(filter-out 96,$(LANES)),_l$(LANES)).xml
SEED ?= 1
export LANES
export COCOTB_RANDOM_SEED := $(SEED)

SOURCE_LISTS = rtl/common/files.f rtl/act/files.f dv/checkers/common.f dv/checkers/act.f
VERILOG_SOURCES = $(addprefix $(SOURCES)/,$(shell cd $(REPO) && cat $(SOURCE_LISTS)))

COMPILE_ARGS += -I$(SOURCES)/rtl/include --assert --x-assign unique --x-initial unique
# make lint runs Verilator -Wall on these files, so the simulation build leaves
# lint and style warnings to it.
COMPILE_ARGS += -Wno-lint -Wno-style -GBUILD_R=1 -GLANES=$(LANES)
COMPILE_ARGS += --output-split 5000 --output-split-cfuncs 2000
BUILD_ARGS += $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(shell nproc))
# Unit runs are short, so their C++ is compiled with light optimization
SIM_OPT ?= -O1
BUILD_ARGS += OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)

# VPI sees the ports of the top and only the internal signals the tests use.
# cocotb's --public-flat-rw is taken out below, because with every signal
# writable Verilator evaluates most of the logic again on each call from the
# testbench. A test that touches another internal signal adds it here as
# module:signal.
TOP_PORTS := $(shell sed -nE 's/^ *(input|output) [^;]*[] ]([a-z_0-9]+);.*/\2/p' $(SOURCES)/rtl/act/prs_act.v)
ifeq ($(TOP_PORTS),)
$(error no ports found in rtl/act/prs_act.v)
endif
VPI_SIGNALS := $(addprefix prs_act:,$(TOP_PORTS))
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
