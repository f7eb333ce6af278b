BUILD ?= ../../build/formal_tilebuf

# The proofs are k-induction, so an induction step that fails leaves them
# undecided and sby exits non-zero, as it does on the time limit or an
# unreached cover.
TASKS := prove_q1 prove_q4 cover_q1 cover_q4

# Bounded runs without the invariants, for checking planted faults
EXTRA := bmc_q1 bmc_q4

all: $(TASKS)

$(TASKS) $(EXTRA):
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_lut_tilebuf.sby $@
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

.PHONY: all $(TASKS) $(EXTRA)
