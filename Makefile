# Perseus-NPU build and check targets. Run from the repository root.
SHELL   := /bin/bash
PYTHON  ?= python3
BUILD_R ?= 0
LANES   ?= 96
BUILDS  ?= 0
export TMPDIR ?= /tmp

RTL_F     := rtl/prs_top.f
UNIT_TBS  := $(sort $(dir $(wildcard dv/unit/*/Makefile)))
VLT_FLAGS := -Wall --top-module prs_top rtl/lint_waivers.vlt

.PHONY: all lint elab test test-model test-unit test-top coverage synth model formal mutants pnr clean

all: lint elab test

# LINT
lint:
	@for build in $(BUILDS); do \
	  echo "lint: BUILD_R=$$build LANES=$(LANES)"; \
	  verilator --lint-only $(VLT_FLAGS) -f $(RTL_F) -GBUILD_R=$$build -GLANES=$(LANES) || exit 1; \
	  slang --quiet -f $(RTL_F) --top prs_top -G BUILD_R=$$build -G LANES=$(LANES) || exit 1; \
	done

# ELABORATION CHECKS
elab:
	@for build in $(BUILDS); do \
	  echo "elab: BUILD_R=$$build LANES=$(LANES)"; \
	  BUILD_R=$$build LANES=$(LANES) yosys -q -c syn/elab.tcl || exit 1; \
	done

# TESTS
test: test-model test-unit test-top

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
