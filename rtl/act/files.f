rtl/act/prs_act_inv_rom.v
rtl/act/prs_act_fetch.v
rtl/act/prs_act_absmax.v
rtl/act/prs_act_quant.v
rtl/act/prs_act_qbuf.v
rtl/act/prs_act_rbuf.v
rtl/act/prs_act_pack.v
rtl/act/prs_act_spad.v
rtl/act/prs_act.v
