[gold]
read_verilog -sv -lib -Igold/rtl/include gold/rtl/jev/ang/ust_jang_mant_mul.v gold/rtl/jev/ust_jev_mul.v gold/rtl/jev/ang/ust_jang_rsqrt.v gold/rtl/jev/ang/ust_jang_sumsq.v gold/rtl/jev/ang/ust_jang_onep.v gold/rtl/jev/ang/ust_jang_gate.v gold/rtl/jev/ang/ust_jang_ratio.v gold/rtl/jev/ang/ust_jang_fix.v gold/rtl/lib/ust_fp_add.v gold/rtl/lib/ust_fp_mul.v
read_verilog -sv -Igold/rtl/include gold/rtl/jev/ang/ust_jang.v wrap_jang.v
prep -top wrap_jang
flatten
opt_clean

[gate]
read_verilog -sv -lib -Igate/rtl/include gate/rtl/jev/ang/ust_jang_mant_mul.v gate/rtl/jev/ust_jev_mul.v gate/rtl/jev/ang/ust_jang_rsqrt.v gate/rtl/jev/ang/ust_jang_sumsq.v gate/rtl/jev/ang/ust_jang_onep.v gate/rtl/jev/ang/ust_jang_gate.v gate/rtl/jev/ang/ust_jang_ratio.v gate/rtl/jev/ang/ust_jang_fix.v gate/rtl/lib/ust_fp_add.v gate/rtl/lib/ust_fp_mul.v
read_verilog -sv -Igate/rtl/include gate/rtl/jev/ang/ust_jang.v wrap_jang.v
prep -top wrap_jang
flatten
opt_clean

# The arithmetic blocks are identical on both sides and kept as black boxes, whose outputs stay
# matched. Every other net inside ust_jang and the unmasked ports of u_jang are left unmatched,
# so that a partition runs from each masked port of wrap_jang back to the inputs and holds the
# tag and valid pipes and the count.
[match *]
gold-nomatch /u_jang\.(?!(ang_d|ang_e|ang_d_norm|ang_gamma_norm|ang_gamma_sq|ang_alpha_beta|ang_rotate|ang_tiny|ang_ratio|ang_inverse|ang_r1|ang_y|ang_g_real|ang_g_imag|ang_r2|ang_c|ang_s_real|ang_s_imag|ang_c_out|ang_s_out|ang_d_norm_pipe\[\d+\]|u_\w+)$).*/
gate-nomatch /u_jang\.(?!(ang_d|ang_e|ang_d_norm|ang_gamma_norm|ang_gamma_sq|ang_alpha_beta|ang_rotate|ang_tiny|ang_ratio|ang_inverse|ang_r1|ang_y|ang_g_real|ang_g_imag|ang_r2|ang_c|ang_s_real|ang_s_imag|ang_c_out|ang_s_out|ang_d_norm_pipe\[\d+\]|u_\w+)$).*/
gold-nomatch /^(rot_pair|sig_valid|sig_col)$/
gate-nomatch /^(rot_pair|sig_valid|sig_col)$/

# k-induction through sby, deep enough to pass the 37 stages of the pipes
[strategy sby]
use sby
depth 40
