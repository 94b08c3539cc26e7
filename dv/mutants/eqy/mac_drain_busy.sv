module mac_drain_busy (
    clk,
    ctl_mac_start,
    ctl_mac_op,
    ctl_mac_hbuf,
    ctl_mac_vbuf,
    ctl_job_m,
    ctl_job_l,
    ctl_job_n,
    ctl_user_nrx,
    ctl_user_row0,
    ctl_user_layer0,
    ctl_layer_user
);
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"

  input clk;
  input ctl_mac_start;
  input [2:0] ctl_mac_op;
  input ctl_mac_hbuf;
  input ctl_mac_vbuf;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_l;
  input [UST_DIM_W-1:0] ctl_job_n;
  input [3*UST_K_MAX-1:0] ctl_user_nrx;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // operand data is tied off, as the property is one of control alone
  ust_mac dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_mac_start(ctl_mac_start),
      .ctl_mac_op(ctl_mac_op),
      .ctl_mac_hbuf(ctl_mac_hbuf),
      .ctl_mac_vbuf(ctl_mac_vbuf),
      .ctl_mac_scale({UST_WIDE_W{1'b0}}),
      .ctl_job_m(ctl_job_m),
      .ctl_job_l(ctl_job_l),
      .ctl_job_n(ctl_job_n),
      .ctl_user_nrx(ctl_user_nrx),
      .ctl_user_row0(ctl_user_row0),
      .ctl_user_layer0(ctl_user_layer0),
      .ctl_layer_user(ctl_layer_user),
      .mac_done(),
      .mac_pv(),
      .mac_hv_rows(),
      .mac_mema_req(),
      .mac_mema_region(),
      .mac_mema_buf(),
      .mac_mema_col(),
      .mac_mema_major(),
      .mac_mema_minor(),
      .mem_mac_mema_rdata({(UST_CWIDE_W * UST_LANES) {1'b0}}),
      .mac_mems_req(),
      .mac_mems_region(),
      .mac_mems_buf(),
      .mac_mems_col(),
      .mac_mems_major(),
      .mac_mems_minor(),
      .mem_mac_mems_rdata({(UST_CWIDE_W * UST_LANES) {1'b0}}),
      .mac_memw_req(),
      .mac_memw_we(),
      .mac_memw_region(),
      .mac_memw_buf(),
      .mac_memw_col(),
      .mac_memw_major(),
      .mac_memw_minor(),
      .mac_memw_mask(),
      .mac_memw_wdata(),
      .mac_t_req(),
      .mac_t_layer(),
      .mac_t_col(),
      .user_t_data({UST_CWIDE_W{1'b0}}),
      .mac_x_req(),
      .mac_x_row(),
      .mac_x_col(),
      .chol_x_data({UST_CWIDE_W{1'b0}})
  );

  // sequencer and power states as ust_mac_seq and ust_mac_power number them
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [2:0] PW_IDLE = 3'd0;
  localparam [2:0] PW_RUN = 3'd1;

  wire busy = dut.mac_busy;
  wire v_op = dut.mac_v_op;
  wire seq_idle = dut.u_seq.seq_state == SEQ_IDLE;
  wire drain_idle = !dut.u_drain.drn_pending && !dut.u_drain.drn_valid_s1;
  wire [2:0] pw_state = dut.u_power.pw_state;

  always @(posedge clk) begin
    if (rst_n) begin
      a_drain_busy : assert (!dut.u_drain.drn_valid_s1 || busy);

      // induction helpers
      a_idle : assert (busy || (seq_idle && !dut.mac_pipe_busy && drain_idle));
      a_power_idle : assert ((busy && v_op) || pw_state == PW_IDLE);
      a_power_flush : assert (!busy || !v_op || pw_state <= PW_RUN || dut.mac_quiet);
    end
  end
endmodule
