BUILD ?= ../../build/formal_dec

# The induction stages leave a failed step undecided, and sby exits non-zero
# on that as on a failed assertion, a cover not reached or the time limit.
# Each later stage assumes the facts of earlier ones, so the stages of one
# harness and width are one proof and all of them run in CHECKS. The bounded
# runs of the push checks and the 96-lane gearbox stay in CHECKS beside the
# induction. The 24-lane gearbox bounded run, the one-row decoder run and
# the covers, which measure the reuse cycles, run by name or with
# make bounded, outside CI.
CHECKS := gearbox_shape_l96 gearbox_shape_l24 gearbox_place_l96 gearbox_place_l24 \
          gearbox_shift_l96 gearbox_shift_l24 gearbox_queue_l96 gearbox_queue_l24 \
          gearbox_rows_l96 gearbox_rows_l24 gearbox_bmc_l96 \
          front_control_l96 front_control_l24 front_data_l96 front_data_l24 \
          front_push_l96 front_push_l24 \
          front_bmc_l96 front_bmc_l24 front_count_l96 front_count_l24
BOUNDED := gearbox_bmc_l24 gearbox_cover_l96 gearbox_cover_l24 front_cover_l96 front_cover_l24 \
           front_deep_l24
GEARBOX := $(filter gearbox_%,$(CHECKS) $(BOUNDED))
FRONT := $(filter front_%,$(CHECKS) $(BOUNDED))

all: $(CHECKS)

bounded: $(BOUNDED)

$(FRONT): front_%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_dec.sby $*
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

$(GEARBOX): gearbox_%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_dec_gearbox.sby $*
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

.PHONY: all bounded $(GEARBOX) $(FRONT)
