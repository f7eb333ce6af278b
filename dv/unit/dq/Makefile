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
# The folders are set here and not taken from the environment, because the
# cocotb makefiles export SIM_BUILD and the results file to the inner makes.
BUILD_DIR ?= $(REPO)/build/dq
SIM_BUILD = $(BUILD_DIR)/sim_build_r$(BUILD_R)_l$(LANES)
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results_r$(BUILD_R)_l$(LANES).xml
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

# VPI sees the ports of the top and only the internal signals the tests use.
# cocotb's --public-flat-rw is taken out below, because with every signal
# writable Verilator evaluates most of the logic again on each call from the
# testbench. A test that touches another internal signal adds it here as
# module:signal.
TOP_PORTS := $(shell sed -nE 's/^ *(input|output) [^;]*[] ]([a-z_0-9]+);.*/\2/p' $(RTL_ROOT)/rtl/dq/prs_dq.v)
ifeq ($(TOP_PORTS),)
$(error no ports found in rtl/dq/prs_dq.v)
endif
VPI_SIGNALS := $(addprefix prs_dq:,$(TOP_PORTS)) \
               prs_dq:bd_pop prs_dq:bd_count prs_dq:claimed prs_dq:commits prs_dq:half_state \
               prs_dq:issue_half prs_dq:pass_count prs_dq:sc_beat prs_dq:tc_pr_ptr prs_dq:tc_sc_ptr \
               prs_dq:tc_wr_ptr prs_dq:write_half prs_dq:writer_active \
               prs_dq_write:aw_busy prs_dq_write:aw_token prs_dq_write:aw_valid prs_dq_write:beat_held \
               prs_dq_write:out_count prs_dq_write:rd_beat prs_dq_write:rd_busy prs_dq_write:rd_phase \
               prs_dq_write:rd_token prs_dq_write:w_bursts prs_dq_write:w_valid \
               prs_dq_issue:f0_end prs_dq_issue:f0_valid prs_dq_issue:ret_busy prs_dq_issue:ret_due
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

.PHONY: regress model
model:
	$(PYTHON) -m pytest -q -p no:cacheprovider test_dq_model.py

regress: model
	$(MAKE) sim BUILD_R=0
	$(MAKE) sim BUILD_R=1
