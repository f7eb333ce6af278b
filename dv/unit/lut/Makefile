# Unit testbench of the lookup-accumulate array (cocotb on Verilator).

REPO        := $(abspath ../../..)
LANES       ?= 96
BUILD_DIR   ?= $(REPO)/build/lut/unit$(if $(filter-out 96,$(LANES)),_l$(LANES))
SIM         := verilator
TOPLEVEL_LANG := verilog
SIM_BUILD   := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml
SEED        ?= 1

rtl_files = $(addprefix $(REPO)/,$(shell cat $(REPO)/$(1)))

VERILOG_SOURCES := $(call rtl_files,rtl/common/files.f) \
                   $(call rtl_files,rtl/lut/files.f) \
                   $(call rtl_files,dv/checkers/common.f) \
                   $(call rtl_files,dv/checkers/lut.f)

COCOTB_TOPLEVEL     := prs_lut
COCOTB_TEST_MODULES := test_lut

EXTRA_ARGS += +incdir+$(REPO)/rtl/include
EXTRA_ARGS += -GLANES=$(LANES)
EXTRA_ARGS += --assert --x-assign unique --x-initial unique
EXTRA_ARGS += -Wno-fatal -Wno-lint -Wno-style
BUILD_ARGS += -j2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export COCOTB_RANDOM_SEED := $(SEED)
export LANES

include $(shell cocotb-config --makefiles)/Makefile.sim
