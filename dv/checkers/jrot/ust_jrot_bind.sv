bind ust_jrot ust_jrot_checker u_jrot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jctl_job_m(jctl_job_m),
    .jseq_op_valid(jseq_op_valid),
    .jseq_op_bubble(jseq_op_bubble),
    .jseq_op_side(jseq_op_side),
    .jseq_op_slice(jseq_op_slice),
    .jseq_op_pair(jseq_op_pair),
    .jseq_op_mode(jseq_op_mode),
    .jrot_gram_valid(jrot_gram_valid),
    .jrot_gram_pair(jrot_gram_pair),
    .jrot_norm_valid(jrot_norm_valid),
    .jrot_mem_we(jrot_mem_we),
    .jrot_vec_valid(jrot_vec_valid)
);
