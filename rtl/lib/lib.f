ust_fp_add.v
ust_fp_mul.v
ust_fp_mul_split.v
ust_cadd.v
ust_cmul.v
ust_fp_narrow.v
ust_fp_widen.v
ust_bf_to_fp.v
ust_fp_to_bf.v
ust_fp_rsqrt_table.v
ust_fp_rsqrt.v
ust_fp_recip_table.v
ust_fp_quad.v
ust_fp_recip_rsqrt.v
ust_fp_fms.v
ust_fp_log2_table.v
ust_fp_log2.v
