rtl/lut/prs_lut_lane.v
rtl/lut/prs_lut_tree.v
rtl/lut/prs_lut_tables.v
rtl/lut/prs_lut_tilebuf.v
rtl/lut/prs_lut_ctrl.v
rtl/lut/prs_lut_fix_add.v
rtl/lut/prs_lut_acc.v
rtl/lut/prs_lut_cv.v
rtl/lut/prs_lut.v
