BUILD ?= ../../build/formal_wf

# The proof is k-induction, so an induction step that fails leaves it
# undecided and sby exits non-zero, as it does on the time limit.
all: prove cover

prove cover:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_wf.sby $@
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

.PHONY: all prove cover
