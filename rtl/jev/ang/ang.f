ust_jang_mant_mul.v
ust_jang_rsqrt.v
ust_jang_sumsq.v
ust_jang_onep.v
ust_jang_gate.v
ust_jang_ratio.v
ust_jang_fix.v
ust_jang.v
