rtl/cor/prs_cor_meta.v
rtl/cor/prs_cor_slice.v
rtl/cor/prs_cor_math.v
rtl/cor/prs_cor.v
