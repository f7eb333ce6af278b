BUILD ?= ../../build/formal_wf

# The proofs are k-induction, so an induction step that fails leaves them
# undecided and sby exits non-zero, as it does on the time limit, a failed
# bounded check or an unreached cover.
TASKS := prove cover prove_wide cover_wide prove_slots16 prove_beats8 prove_slots16_beats8 \
    live cover_live

# Outside make formal: 32 slots, which take about four minutes, the shipped
# sizes, which end at the time limit, and bounded runs without the
# invariants, for checking planted faults.
EXTRA := prove_slots32 prove_shipped bmc bmc_wide

all: $(TASKS)

long: prove_slots32

shipped: prove_shipped

$(TASKS) $(EXTRA):
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_wf.sby $@
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

.PHONY: all long shipped $(TASKS) $(EXTRA)
