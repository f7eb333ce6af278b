rtl/dec/prs_dec_5t.v
rtl/dec/prs_dec_unpack.v
rtl/dec/prs_dec_meta.v
rtl/dec/prs_dec_gearbox.v
rtl/dec/prs_dec.v
