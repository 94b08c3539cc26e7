bind ust_jdma ust_jdma_checker u_ust_jdma_checker (
    .*,
    .wlen_count(u_store.u_wlen.len_count),
    .wlen_open (u_store.u_wlen.w_open)
);
