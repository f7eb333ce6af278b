BUILD ?= ../../build/formal_tilebuf

TASKS := bmc_q1 bmc_q4

all: $(TASKS)

prove_q1 prove_q4 bmc_q1 bmc_q4 cover_q1 cover_q4:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_lut_tilebuf.sby $@
