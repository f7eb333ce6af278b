# Perseus-NPU build and check targets. Run from the repository root.
SHELL   := /bin/bash
PYTHON  ?= python3
BUILD_R ?= 0
LANES   ?= 96
JOBS    ?= $(shell nproc)
export TMPDIR ?= /tmp

# Every simulator build compiles the same Verilator runtime and most mutant
# copies the same model files, so compiler output is cached when ccache is
# installed (.ci/run installs it)
export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# Builds and widths checked by lint and elab. make test also runs both builds
# at both widths, every model but build D at 96 lanes on a test list below.
BUILDS    ?= 0 1
LANES_ALL ?= 96 24

# Under a parent make -j the jobserver sets the parallelism, else JOBS does
PARALLEL := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(JOBS))

RTL_F     := rtl/prs_top.f
VLT_FLAGS := -Wall --quiet-stats --top-module prs_top rtl/lint_waivers.vlt
CONFIGS   := $(foreach build,$(BUILDS),$(foreach lanes,$(LANES_ALL),r$(build)_l$(lanes)))
build_of   = $(patsubst r%,%,$(word 1,$(subst _, ,$(1))))
lanes_of   = $(patsubst l%,%,$(word 2,$(subst _, ,$(1))))

# A unit's checker list joins when its RTL list is in the top
CHECKER_LISTS   := $(shell $(PYTHON) dv/tb/flist.py checkers . $(RTL_F))
CHECKER_SOURCES := $(shell cat $(CHECKER_LISTS))
CHECKER_LEFT    := $(filter-out $(CHECKER_LISTS),$(wildcard dv/checkers/*.f))
UNLISTED := $(filter-out $(shell cat $(wildcard dv/checkers/*.f)),$(wildcard dv/checkers/*.sv))
ifneq ($(UNLISTED),)
$(error checkers in no dv/checkers list: $(UNLISTED))
endif

UNITS := $(sort $(notdir $(patsubst %/Makefile,%,$(wildcard dv/unit/*/Makefile))))

.PHONY: all lint elab test test-all test-model test-unit test-top test-top-l24 test-top-l24-full test-top-full \
  test-mutants coverage synth model formal mutants mutants-prove pnr clean

all: lint elab test

# LINT
# The RTL is linted as shipped, then again with the bound checkers, so a
# checker warning fails too.
LINT_TARGETS := $(addprefix lint-,$(CONFIGS))
.PHONY: $(LINT_TARGETS)
lint:
	@$(if $(CHECKER_LEFT),echo "lint: $(CHECKER_LEFT) left out as the unit is not in $(RTL_F)")
	@$(MAKE) --no-print-directory $(PARALLEL) -O $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	@echo "lint: BUILD_R=$(call build_of,$*) LANES=$(call lanes_of,$*)"
	@verilator --lint-only $(VLT_FLAGS) -f $(RTL_F) -GBUILD_R=$(call build_of,$*) -GLANES=$(call lanes_of,$*)
	@verilator --lint-only $(VLT_FLAGS) -f $(RTL_F) $(CHECKER_SOURCES) \
	  -GBUILD_R=$(call build_of,$*) -GLANES=$(call lanes_of,$*)
	@slang --quiet -Werror -f $(RTL_F) --top prs_top -G BUILD_R=$(call build_of,$*) -G LANES=$(call lanes_of,$*)
	@slang --quiet -Werror -f $(RTL_F) $(CHECKER_SOURCES) --top prs_top \
	  -G BUILD_R=$(call build_of,$*) -G LANES=$(call lanes_of,$*)

# ELABORATION CHECKS
ELAB_TARGETS := $(addprefix elab-,$(CONFIGS))
.PHONY: $(ELAB_TARGETS)
elab:
	@$(MAKE) --no-print-directory $(PARALLEL) -O $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@echo "elab: BUILD_R=$(call build_of,$*) LANES=$(call lanes_of,$*)"
	@BUILD_R=$(call build_of,$*) LANES=$(call lanes_of,$*) yosys -q -c syn/elab.tcl

# TESTS
# Every step shares one job pool. A top-level suite waits for its model, and
# the unit steps take the slots that the models' serial Verilator passes leave
# free. -k lets the other steps finish after a failure, so that one run
# reports every failure. The proofs of make formal run in the same pool.
test:
	@$(MAKE) --no-print-directory $(PARALLEL) -k -O test-all

test-all: test-top test-top-l24 test-unit test-model test-mutants formal

test-model:
	cd dv && $(PYTHON) -m pytest -q model

UNIT_TARGETS := $(addprefix unit-,$(UNITS))
.PHONY: $(UNIT_TARGETS)
test-unit: $(UNIT_TARGETS)

$(UNIT_TARGETS): unit-%:
	+@echo "test: dv/unit/$*" && $(MAKE) --no-print-directory -C dv/unit/$*

# Testbenches that also run their build R or 24-lane models
UNIT_VARIANTS := unit-lut-r1 unit-lut-l24 unit-lut-r1-l24 unit-act-l24 unit-dq-l24 unit-dec-l24
.PHONY: $(UNIT_VARIANTS)
test-unit: $(UNIT_VARIANTS)
unit-lut-r1:
	+@echo "test: dv/unit/lut BUILD_R=1" && $(MAKE) --no-print-directory -C dv/unit/lut BUILD_R=1
unit-lut-l24:
	+@echo "test: dv/unit/lut LANES=24" && $(MAKE) --no-print-directory -C dv/unit/lut LANES=24
unit-lut-r1-l24:
	+@echo "test: dv/unit/lut BUILD_R=1 LANES=24" && $(MAKE) --no-print-directory -C dv/unit/lut BUILD_R=1 LANES=24
unit-act-l24:
	+@echo "test: dv/unit/act LANES=24" && $(MAKE) --no-print-directory -C dv/unit/act LANES=24
unit-dq-l24:
	+@echo "test: dv/unit/dq LANES=24" && $(MAKE) --no-print-directory -C dv/unit/dq LANES=24
unit-dec-l24:
	+@echo "test: dv/unit/dec LANES=24" && $(MAKE) --no-print-directory -C dv/unit/dec LANES=24

# Top-level suites. Each model is built once in build/tb/r<build>_l<lanes>,
# then its tests run in parallel.
TOP_BUILD := $(CURDIR)/build/$(if $(filter 1,$(RTL_COVERAGE)),coverage/tb,tb)

# The 24-lane layout configuration runs a subset on the same model and images
L24_TESTS := test_gemv_two_bit_2048 test_k_range test_n_range test_five_trit test_three_of_four \
  test_scale_per_tensor test_scale_per_group test_batch test_mixed_packings_queued \
  test_error_illegal_code test_error_weight_slverr test_error_abort_frees_scratchpad \
  test_reset_mid_job test_reset_first_cycle_access test_target_packing_change \
  test_registers test_error_ring_access test_error_descriptor_field test_reset_drain_sweep \
  test_quantize_buffer_full test_error_abort_full_buffers_paced test_scratchpad_odd_sweep \
  test_error_abort_full_buffers test_random_jobs test_error_record_write_job_behind \
  test_error_write_holds_next_block test_error_short_at_block_end test_error_short_cut_sweep \
  test_scale_per_group_small_term test_scale_per_group_wide_random

# Build R runs its own tests and a main-path subset of build D's on the
# 96-lane model, so CI keeps to its time budget. make test-top-full runs every
# test on every model.
R96_TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\)(dut).*/\1/p' dv/tb/test_build_r.py) \
  test_gemv_two_bit_2048 test_k_range test_three_of_four test_scale_per_group test_batch \
  test_error_illegal_code test_reset_mid_job test_registers test_random_jobs \
  test_error_record_write_job_behind test_error_short_at_block_end test_error_short_cut_sweep \
  test_scale_per_group_small_term test_scale_per_group_wide_random

# Build R at 24 lanes in CI: the main path, residuals in the padded tail, a
# residual error, a failed record with a job behind it, streams cut at tile
# and row block ends, the per-group sums, one reset and the random job queue
R24_TESTS := test_r_packings test_r_tail_index test_r_error_index test_r_reset_mid_job \
  test_random_jobs test_error_record_write_job_behind test_error_short_at_block_end \
  test_error_short_cut_sweep test_scale_per_group_small_term test_scale_per_group_wide_random \
  test_r_scale_per_group_wide

TOP_MODELS := model-r0-l96 model-r0-l24 model-r1-l96 model-r1-l24
.PHONY: test-models $(TOP_MODELS)
test-models: $(TOP_MODELS)

$(TOP_MODELS): model-r%:
	+@$(MAKE) --no-print-directory -C dv/tb BUILD_R=$(word 1,$(subst -l, ,$*)) LANES=$(word 2,$(subst -l, ,$*)) \
	  SIM_BUILD=$(TOP_BUILD)/r$(word 1,$(subst -l, ,$*))_l$(word 2,$(subst -l, ,$*)) model

# name, build, lanes, variable holding the test list (empty for every test),
# further settings of dv/tb
define top_suite
.PHONY: $(1)
$(1):
	@rm -f $(TOP_BUILD)/$(1).xml
	+-@$(MAKE) --no-print-directory -C dv/tb BUILD_R=$(2) LANES=$(3) SIM_BUILD=$(TOP_BUILD)/r$(2)_l$(3) \
	  SUITE_RESULTS=$(TOP_BUILD)/$(1).xml $(if $(4),TESTS="$$($(4))") $(5)
	@$(PYTHON) dv/check_results.py $(TOP_BUILD)/$(1).xml
endef
$(eval $(call top_suite,top-r0-l96,0,96,))
$(eval $(call top_suite,top-r0-l24,0,24,L24_TESTS))
$(eval $(call top_suite,top-r1-l96,1,96,R96_TESTS))
$(eval $(call top_suite,top-r1-l24,1,24,R24_TESTS))
$(foreach build,0 1,$(eval $(call top_suite,top-r$(build)-l96-full,$(build),96,)))
$(foreach build,0 1,$(eval $(call top_suite,top-r$(build)-l24-full,$(build),24,)))

top-r0-l96 top-r0-l96-full: model-r0-l96
top-r0-l24 top-r0-l24-full: model-r0-l24
top-r1-l96 top-r1-l96-full: model-r1-l96
top-r1-l24 top-r1-l24-full: model-r1-l24

# Random initial state: the reset tests again at four more seeds, each
# changing the simulator's initial values and the RAM models' undefined read
# data but not the stimulus
SEED_TESTS := test_reset_first_cycle_access test_reset_mid_job test_reset_drain_sweep
SEEDS      := 1 2 3 4
$(foreach seed,$(SEEDS),$(eval $(call top_suite,top-r0-l96-seed$(seed),0,96,SEED_TESTS,\
  SEED=$(seed) RESULTS_DIR=$(TOP_BUILD)/r0_l96/results_seed$(seed))))
$(foreach seed,$(SEEDS),top-r0-l96-seed$(seed)): model-r0-l96

test-top: top-r0-l96 top-r1-l96 $(foreach seed,$(SEEDS),top-r0-l96-seed$(seed))
test-top-l24: top-r0-l24 top-r1-l24

# Every test on every model, outside CI
test-top-full: top-r0-l96-full top-r1-l96-full top-r0-l24-full top-r1-l24-full
test-top-l24-full: top-r0-l24-full top-r1-l24-full

# Planted test bugs of the units whose tests pass, each on its own copy. A row
# runs only after every build of its unit's testbench passed in the same run,
# so that the copy finds that build's objects in the compiler cache.
MUTANT_UNITS ?= wf dec act lut dq cor tbl
MUTANT_WORK  := $(CURDIR)/build/mutants
MUTANT_ROWS  := $(shell $(PYTHON) dv/mutants/run.py --list --unit-benches --units $(MUTANT_UNITS))
MUTANT_IDS   := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(row))))

# A row also waits for the CI models, so that the longest path, a model and
# then its suite, gets the job slots first.
define mutant_row
.PHONY: mutant-$(1)
mutant-$(1): unit-$(2) $(filter unit-$(2)-%,$(UNIT_VARIANTS)) | model-r0-l96 model-r0-l24 model-r1-l96
	+@$$(MUTANT_UNIT_ENV) $(PYTHON) dv/mutants/run.py --rows $(1) --jobs 1 --work $(MUTANT_WORK) > /dev/null || true
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_row,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

# The sequencer's rows run top-level tests on 24-lane copies of the whole
# block, after the 24-lane suite that holds those tests has passed. M16 goes
# first, so the others build from its compiler cache.
MUTANT_TOP_ROWS := $(shell $(PYTHON) dv/mutants/run.py --list --top-level --units seq)
MUTANT_TOP_IDS  := $(foreach row,$(MUTANT_TOP_ROWS),$(word 1,$(subst :, ,$(row))))

define mutant_top_row
.PHONY: mutant-$(1)
mutant-$(1): top-r0-l24 $(if $(filter-out M16,$(1)),| mutant-M16)
	+@$(PYTHON) dv/mutants/run.py --rows $(1) --jobs 1 --work $(MUTANT_WORK) > /dev/null || true
endef
$(foreach id,$(MUTANT_TOP_IDS),$(eval $(call mutant_top_row,$(id))))

test-mutants: $(addprefix mutant-,$(MUTANT_IDS) $(MUTANT_TOP_IDS))
	$(PYTHON) dv/mutants/run.py --report --rows $(MUTANT_IDS) $(MUTANT_TOP_IDS) --work $(MUTANT_WORK)

# LINE, BRANCH AND COVER-PROPERTY COVERAGE
# make test RTL_COVERAGE=1 builds every simulator with coverage counters, the
# top-level models in build/coverage/tb, and every simulation writes its data
# file. make coverage then reports that run without simulating again.
RTL_COVERAGE ?= 0
ifeq ($(RTL_COVERAGE),1)
UNIT_COVERAGE_COMPILE := --coverage-line --coverage-user -Wno-SIDEEFFECT
UNIT_COVERAGE_SIM     := +verilator+coverage+file+$$(SIM_BUILD)/coverage.dat
$(UNIT_TARGETS) $(UNIT_VARIANTS): export COMPILE_ARGS := $(UNIT_COVERAGE_COMPILE)
$(UNIT_TARGETS) $(UNIT_VARIANTS): export SIM_ARGS := $(UNIT_COVERAGE_SIM)

# The copies of the planted test bugs build their unit testbench with the same
# counters, so that the generated C++ matches the unit run's and its objects
# come from the compiler cache. The copies' data files are not reported.
MUTANT_UNIT_ENV := COMPILE_ARGS='$(UNIT_COVERAGE_COMPILE)' SIM_ARGS='$(UNIT_COVERAGE_SIM)'
endif

coverage:
	$(PYTHON) dv/coverage_report.py

# SYNTHESIS AND TIMING AT FULL SIZE
synth:
	LANES=$(LANES) BUILD_R=$(BUILD_R) syn/synth.sh

# PROTOCOL MODELS, OUTSIDE CI
model:
	syn/model.sh

# FORMAL PROOFS
# Every proof task of every folder shares the job pool.
FORMAL_DIRS := $(notdir $(patsubst %/Makefile,%,$(wildcard formal/*/Makefile)))
.PHONY: $(addprefix formal-,$(FORMAL_DIRS))
formal: $(addprefix formal-,$(FORMAL_DIRS))

$(addprefix formal-,$(FORMAL_DIRS)): formal-%:
	+@echo "formal: formal/$*" && $(MAKE) --no-print-directory -C formal/$*

# PLANTED TEST BUGS, EVERY ROW, AND THE EQUIVALENCE PROOFS
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

mutants-prove:
	$(MAKE) -C dv/mutants prove

# LAYOUT
# The 24-lane engine is past the 40,000 cells a layout run takes whole, so
# each unit is laid out alone from syn/config.mk, build D apart from the
# correction unit, which exists only in build R. UNIT=<unit> runs one.
PNR_UNITS ?= seq wf dec act tbl lut dq cor
pnr:
	@status=0; for unit in $(if $(filter command line,$(origin UNIT)),$(UNIT),$(PNR_UNITS)); do \
	  UNIT=$$unit LANES=24 BUILD_R=$$([ $$unit = cor ] && echo 1 || echo 0) syn/pnr.sh || status=1; \
	done; exit $$status

# GATE-LEVEL TESTS, OUTSIDE CI
# The 24-lane build D netlist runs in Icarus (dv/gate). It is synthesized
# again first when it is missing or older than the RTL it is made from.
GATE_NETLIST := build/synth_l24_r0/results/asap7/prs_top_l24_r0/base/1_2_yosys.v
GATE_LISTS   := $(foreach unit,common seq wf dec act tbl lut dq cor top,rtl/$(unit)/files.f)
GATE_RTL     := $(GATE_LISTS) $(shell cat $(GATE_LISTS)) $(wildcard rtl/include/*) syn/config.mk
.PHONY: gate
gate: $(GATE_NETLIST)
	$(MAKE) --no-print-directory -C dv/gate NETLIST=$(CURDIR)/$(GATE_NETLIST)

$(GATE_NETLIST): $(GATE_RTL)
	$(MAKE) --no-print-directory synth LANES=24 BUILD_R=0

clean:
	rm -rf build dv/tb/sim_build dv/unit/*/sim_build
