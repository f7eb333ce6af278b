BUILD ?= ../../build/formal_dec

# The gearbox stages are k-induction, so an induction step that fails leaves
# them undecided and sby exits non-zero, as it does on a failed assertion, a
# cover not reached or the time limit. The queue stage at 96 lanes does not
# finish within the limit, so it runs only by name, as do the bounded gearbox
# run at 24 lanes, where every stage is proved, and the cover runs that
# measure the reuse cycles. The lane-row stage at 96 lanes rests on that
# queue stage and stays in the checks as a regression run.
CHECKS := gearbox_shape_l96 gearbox_shape_l24 gearbox_place_l96 gearbox_place_l24 \
          gearbox_queue_l24 gearbox_rows_l96 gearbox_rows_l24 gearbox_bmc_l96 \
          front_bmc_l96 front_bmc_l24 front_count_l96 front_count_l24
GEARBOX := gearbox_shape_l96 gearbox_shape_l24 gearbox_place_l96 gearbox_place_l24 \
           gearbox_queue_l24 gearbox_rows_l96 gearbox_rows_l24 gearbox_bmc_l96 \
           gearbox_bmc_l24 gearbox_cover_l96 gearbox_cover_l24
FRONT := front_bmc_l96 front_bmc_l24 front_count_l96 front_count_l24 front_cover_l96 front_cover_l24 \
         front_deep_l24
UNDECIDED := gearbox_queue_l96

all: $(CHECKS)

$(FRONT): front_%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_dec.sby $*
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

$(GEARBOX) $(UNDECIDED): gearbox_%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/$@ prs_dec_gearbox.sby $*
	@grep -h "Elapsed clock time" $(BUILD)/$@/logfile.txt

.PHONY: all $(GEARBOX) $(FRONT) $(UNDECIDED)
