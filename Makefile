# Perseus-NPU build and check targets. Run from the repository root.
SHELL   := /bin/bash
PYTHON  ?= python3
BUILD_R ?= 0
LANES   ?= 96
BUILDS  ?= 0
LANES_ALL ?= 96 24
export TMPDIR ?= /tmp

RTL_F     := rtl/prs_top.f
UNIT_TBS  := $(sort $(dir $(wildcard dv/unit/*/Makefile)))
VLT_FLAGS := -Wall --top-module prs_top rtl/lint_waivers.vlt

.PHONY: all lint elab test test-model test-unit test-top test-top-l24 coverage synth model formal mutants pnr clean

all: lint elab test

# LINT
lint:
	@for build in $(BUILDS); do for lanes in $(LANES_ALL); do \
	  echo "lint: BUILD_R=$$build LANES=$$lanes"; \
	  verilator --lint-only $(VLT_FLAGS) -f $(RTL_F) -GBUILD_R=$$build -GLANES=$$lanes || exit 1; \
	  slang --quiet -f $(RTL_F) --top prs_top -G BUILD_R=$$build -G LANES=$$lanes || exit 1; \
	done; done

# ELABORATION CHECKS
elab:
	@for build in $(BUILDS); do for lanes in $(LANES_ALL); do \
	  echo "elab: BUILD_R=$$build LANES=$$lanes"; \
	  BUILD_R=$$build LANES=$$lanes yosys -q -c syn/elab.tcl || exit 1; \
	done; done

# TESTS
test: test-model test-unit test-top test-top-l24

test-model:
	cd dv && $(PYTHON) -m pytest -q model

test-unit:
	@for dir in $(UNIT_TBS); do \
	  echo "test: $$dir"; \
	  $(MAKE) -C $$dir || exit 1; \
	done

test-top:
	$(MAKE) -C dv/tb
	$(PYTHON) dv/check_results.py dv/tb/results.xml

# The 24-lane layout configuration runs a smoke subset on the same model and images.
L24_TESTS := test_gemv_two_bit_2048 test_k_range test_n_range test_five_trit test_three_of_four \
  test_scale_per_tensor test_scale_per_group test_batch test_mixed_packings_queued
test-top-l24:
	$(MAKE) -C dv/tb LANES=24 SIM_BUILD=sim_build_l24 TESTS="$(L24_TESTS)"
	$(PYTHON) dv/check_results.py dv/tb/results.xml

# LINE, BRANCH AND COVER-PROPERTY COVERAGE
coverage:
	$(PYTHON) dv/coverage_report.py

# SYNTHESIS AND TIMING AT FULL SIZE
synth:
	LANES=$(LANES) BUILD_R=$(BUILD_R) syn/synth.sh

# PROTOCOL MODELS, OUTSIDE CI
model:
	syn/model.sh

# FORMAL PROOFS
formal:
	@for dir in $(sort $(dir $(wildcard formal/*/Makefile))); do \
	  $(MAKE) -C $$dir || exit 1; \
	done

# PLANTED TEST BUGS
mutants:
	$(PYTHON) dv/mutants/run.py

clean:
	rm -rf build dv/tb/sim_build dv/unit/*/sim_build
