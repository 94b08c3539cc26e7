bind ust_pwr ust_pwr_chk u_pwr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_pwr_start(ctl_pwr_start),
    .ctl_pwr_scale_start(ctl_pwr_scale_start),
    .pwr_done(pwr_done),
    .pwr_scale_done(pwr_scale_done),
    .pwr_chol_start(pwr_chol_start),
    .pwr_chol_slot(pwr_chol_slot),
    .chol_ready(chol_ready),
    .chol_done(chol_done),
    .chol_done_slot(chol_done_slot),
    .pwr_inc_valid(pwr_inc_valid),
    .pwr_inc(pwr_x_slot),
    .pwr_state(pwr_state)
);
