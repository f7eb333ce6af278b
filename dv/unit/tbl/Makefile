# Unit testbench of the table builder (cocotb on Verilator).
# Without LANES the model check, then the 96-lane build D, 24-lane build D
# and 96-lane build R models run, each in its own build.

REPO := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES := ../../..
PYTHON ?= python3

ifeq ($(LANES),)

.PHONY: all sim model
all sim: model
	$(MAKE) LANES=96 BUILD_R=0
	$(MAKE) LANES=24 BUILD_R=0
	$(MAKE) LANES=96 BUILD_R=1

model:
	$(PYTHON) -m pytest -q -p no:cacheprovider test_tbl_model.py

else

BUILD_R     ?= 0
BUILD_DIR   ?= $(REPO)/build/tbl/unit_l$(LANES)_r$(BUILD_R)
SIM         := verilator
TOPLEVEL_LANG := verilog
SIM_BUILD   := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml
SEED        ?= 1

rtl_files = $(addprefix $(SOURCES)/,$(shell cat $(REPO)/$(1)))

VERILOG_SOURCES := $(call rtl_files,rtl/tbl/files.f) \
                   $(call rtl_files,dv/checkers/tbl.f)

COCOTB_TOPLEVEL     := prs_tbl
COCOTB_TEST_MODULES := test_tbl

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

# VPI sees the ports of the top and only the internal signals the tests use.
# cocotb's --public-flat-rw is taken out below, because with every signal
# writable Verilator evaluates most of the logic again on each call from the
# testbench. A test that touches another internal signal adds it here as
# module:signal.
TOP_PORTS := $(shell sed -nE 's/^ *(input|output) [^;]*[] ]([a-z_0-9]+);.*/\2/p' $(SOURCES)/rtl/tbl/prs_tbl.v)
ifeq ($(TOP_PORTS),)
$(error no ports found in rtl/tbl/prs_tbl.v)
endif
VPI_SIGNALS := $(addprefix prs_tbl:,$(TOP_PORTS))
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

endif
