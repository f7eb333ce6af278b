SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
REPO            := $(abspath ../../..)
# Sources are named relative to this folder, so that a copy of the tree
# generates the same C++ and its objects come from the compiler cache
SOURCES         := ../../..
TOPLEVEL        := prs_wf
COCOTB_TEST_MODULES := test_wf
BUILD_DIR       ?= $(REPO)/build/wf
SIM_BUILD       := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml

VERILOG_SOURCES := $(addprefix $(SOURCES)/,$(shell cat $(REPO)/rtl/common/files.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/rtl/wf/files.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/common.f)) \
                   $(addprefix $(SOURCES)/,$(shell cat $(REPO)/dv/checkers/wf.f))

EXTRA_ARGS      += +incdir+$(SOURCES)/rtl/include $(CHECK_ARGS) $(NO_LINT_ARGS)
EXTRA_ARGS      += $(SPLIT_ARGS)

# Internal signals the tests use
VPI_SIGNALS := prs_wf_rob:prs_wf_bank_block prs_wf_rob:prs_wf_drain_beat prs_wf_rob:prs_wf_drain_go \
               prs_wf_rob:prs_wf_slot_busy prs_wf_rob:prs_wf_w_entry_s2 prs_wf_rob:prs_wf_w_valid_s2 \
               prs_wf_rob:skid_held

include ../unit.mk

# The bench draws its traffic from RANDOM_SEED and its drive points from
# cocotb's seed
export RANDOM_SEED := $(SEED)
