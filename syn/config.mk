# DESIGN
# UNIT names one unit top (tbl for prs_tbl) to synthesize in place of prs_top.
export PLATFORM        = asap7
LANES                 ?= 96
BUILD_R               ?= 0
UNIT                  ?= top
export DESIGN_NAME     = prs_$(UNIT)
export DESIGN_NICKNAME = prs_$(UNIT)_l$(LANES)_r$(BUILD_R)

# SOURCES
PRS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ifeq ($(UNIT),top)
PRS_UNITS := common seq wf dec act tbl lut dq cor top
else
PRS_UNITS := common $(UNIT)
endif
export VERILOG_FILES = $(foreach unit,$(PRS_UNITS),$(addprefix $(PRS_ROOT)/,$(shell cat $(PRS_ROOT)/rtl/$(unit)/files.f)))
export VERILOG_INCLUDE_DIRS = $(PRS_ROOT)/rtl/include
export VERILOG_DEFINES = -DPRS_ASAP7
# Units without one of these parameters ignore it.
export VERILOG_TOP_PARAMS = LANES $(LANES) BUILD_R $(BUILD_R)
export SDC_FILE = $(PRS_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# MACROS AND CORNERS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Dequantize is mostly its eight memory macros, whose pins line one long edge
# each. They stand in a column at each side of the die and a stack of two
# pairs in its middle, pin edges facing the logic between them, and the
# unit's ports are placed on the top edge and the upper side edges. Placed by
# the flow, macros faced pin edge to pin edge and most ports sat beneath a
# row of macros, whose corner global routing overflowed, and at 55 %
# utilization detailed placement left 13 cells unplaced.
ifeq ($(UNIT),dq)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 250 250
export CORE_AREA = 1.08 1.08 248.92 248.92
export MACRO_PLACEMENT_TCL = $(PRS_ROOT)/syn/dq_macros.tcl
export IO_CONSTRAINTS = $(PRS_ROOT)/syn/dq_pins.tcl
endif

# CLOCK TREE
# Macro clock pins are clustered at most two to a buffer within 60 um. With
# the default of four within 168 um, the macros of a dequantize placed by the
# flow got their clock about 150 ps after the flops driving their data pins,
# more hold than repair could buffer. The other arguments are the flow's
# defaults.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 -macro_clustering_max_diameter 60

# In the fixed dequantize floorplan the clustering above puts the macros'
# clock about 250 ps after the gated registers that feed them, and hold is
# short by up to 141 ps at 766 endpoints after clock tree synthesis. The
# default clustering leaves 71 ps at 592, so dequantize keeps the default.
ifeq ($(UNIT),dq)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PRS_ROOT)/syn/dq_cts_repair.tcl
endif

# TIMING REPAIR
# Hold is repaired with estimated wires, and routed wires shift short paths
# by a few picoseconds, so the repair keeps this margin in picoseconds.
export HOLD_SLACK_MARGIN = 20

# In dequantize, routing moved the gated registers' clock against the ungated
# ones by up to 40 ps, and 27 flop-to-flop and macro data paths missed hold
# by up to 19.6 ps with the margin above. With 50 ps hold passes, but 20
# scale port inputs then miss setup at WC by up to 80.6 ps (README, Known
# issues).
ifeq ($(UNIT),dq)
export HOLD_SLACK_MARGIN = 50
endif
