# Equivalence proofs of the planted test bugs whose table row expects equivalent.

REPO   := $(abspath ../..)
PYTHON ?= python3
JOBS   ?= 2

.PHONY: prove
prove:
	cd $(REPO) && $(PYTHON) dv/mutants/run.py --prove --jobs $(JOBS) --work $(REPO)/build/mutants-prove
