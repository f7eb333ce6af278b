BUILD ?= ../../build/wf/formal

all: bmc

bmc bmc_no_flush prove cover:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_wf.sby $@
