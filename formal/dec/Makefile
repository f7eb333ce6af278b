BUILD ?= ../../build/formal_dec

TASKS := front_bmc_l96 front_bmc_l24 gearbox_bmc_l96 gearbox_bmc_l24

all: $(TASKS)

front_%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_dec.sby $*

gearbox_%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_dec_gearbox.sby $*
