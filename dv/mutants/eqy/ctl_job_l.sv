module ctl_job_l (
    clk,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_rready,
    dma_rd_done,
    dma_rd_err,
    dma_wr_done,
    dma_wr_err,
    dma_desc_valid,
    dma_desc_word,
    dma_desc_data,
    mac_finish,
    user_done,
    user_wsr,
    user_guard_fail,
    user_converged,
    user_numeric,
    pwr_done,
    pwr_mu,
    pwr_mu0_infeasible,
    pwr_search_fail,
    pwr_scale_done,
    pwr_scale_run,
    pwr_scale,
    pwr_scale_second,
    pwr_scale_split
);
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  `include "ust_regs.vh"

  input clk;
  input [11:0] s_axil_awaddr;
  input [2:0] s_axil_awprot;
  input s_axil_awvalid;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  input s_axil_wvalid;
  input s_axil_bready;
  input [11:0] s_axil_araddr;
  input [2:0] s_axil_arprot;
  input s_axil_arvalid;
  input s_axil_rready;
  input dma_rd_done;
  input dma_rd_err;
  input dma_wr_done;
  input dma_wr_err;
  input dma_desc_valid;
  input [6:0] dma_desc_word;
  input [UST_WIDE_W-1:0] dma_desc_data;
  input mac_finish;
  input user_done;
  input [UST_WIDE_W-1:0] user_wsr;
  input user_guard_fail;
  input user_converged;
  input user_numeric;
  input pwr_done;
  input [UST_WIDE_W-1:0] pwr_mu;
  input pwr_mu0_infeasible;
  input pwr_search_fail;
  input pwr_scale_done;
  input pwr_scale_run;
  input [UST_WIDE_W-1:0] pwr_scale;
  input [UST_WIDE_W-1:0] pwr_scale_second;
  input pwr_scale_split;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire ctl_mac_start;
  wire [UST_DIM_W-1:0] ctl_job_l;

  // The array is modelled by its op acceptance alone, as ust_mac has it: a start is taken while
  // the array is idle, and an op ends with mac_done at any later cycle that mac_finish picks.
  reg mac_busy;
  reg mac_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_busy <= 1'b0;
      mac_done <= 1'b0;
    end else begin
      mac_done <= 1'b0;
      if (ctl_mac_start && !mac_busy) begin
        mac_busy <= 1'b1;
      end else if (mac_busy && mac_finish) begin
        mac_busy <= 1'b0;
        mac_done <= 1'b1;
      end
    end
  end

  ust_ctl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(),
      .s_axil_bresp(),
      .s_axil_bvalid(),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(),
      .s_axil_rdata(),
      .s_axil_rresp(),
      .s_axil_rvalid(),
      .s_axil_rready(s_axil_rready),
      .irq(),
      .ctl_job_m(),
      .ctl_job_k(),
      .ctl_job_l(ctl_job_l),
      .ctl_job_n(),
      .ctl_job_p(),
      .ctl_job_thr(),
      .ctl_job_iters(),
      .ctl_job_rounds(),
      .ctl_user_nrx(),
      .ctl_user_nstr(),
      .ctl_user_row0(),
      .ctl_user_layer0(),
      .ctl_user_alpha(),
      .ctl_user_sigma2(),
      .ctl_layer_user(),
      .ctl_row_user(),
      .ctl_phase(),
      .ctl_dma_rd_start(),
      .ctl_dma_rd_cmd(),
      .ctl_dma_rd_addr(),
      .ctl_dma_rd_buf(),
      .ctl_dma_rd_rows(),
      .ctl_dma_rd_cols(),
      .dma_rd_done(dma_rd_done),
      .dma_rd_err(dma_rd_err),
      .ctl_dma_wr_start(),
      .ctl_dma_wr_cmd(),
      .ctl_dma_wr_addr(),
      .ctl_dma_wr_buf(),
      .ctl_dma_record(),
      .ctl_dma_wr_rows(),
      .ctl_dma_wr_cols(),
      .dma_wr_done(dma_wr_done),
      .dma_wr_err(dma_wr_err),
      .dma_desc_valid(dma_desc_valid),
      .dma_desc_word(dma_desc_word),
      .dma_desc_data(dma_desc_data),
      .ctl_mem_vexp_clear(),
      .ctl_mem_vexp_buf(),
      .ctl_mac_start(ctl_mac_start),
      .ctl_mac_op(),
      .ctl_mac_hbuf(),
      .ctl_mac_vbuf(),
      .ctl_mac_scale(),
      .mac_done(mac_done),
      .ctl_user_start(),
      .ctl_user_iter(),
      .user_done(user_done),
      .user_wsr(user_wsr),
      .user_guard_fail(user_guard_fail),
      .user_converged(user_converged),
      .user_numeric(user_numeric),
      .ctl_pwr_start(),
      .ctl_pwr_scale_start(),
      .ctl_pwr_scale_force(),
      .pwr_done(pwr_done),
      .pwr_mu(pwr_mu),
      .pwr_mu0_infeasible(pwr_mu0_infeasible),
      .pwr_search_fail(pwr_search_fail),
      .pwr_scale_done(pwr_scale_done),
      .pwr_scale_run(pwr_scale_run),
      .pwr_scale(pwr_scale),
      .pwr_scale_second(pwr_scale_second),
      .pwr_scale_split(pwr_scale_split)
  );

  wire [4:0] state = dut.u_seq.state;
  wire [2:0] fstate = dut.u_seq.fstate;
  wire job_ok = dut.u_seq.job_code == UST_ST_OK;
  wire ahead_ok = dut.u_seq.ahead_code == UST_ST_OK;
  wire checking = dut.u_desc.chk_active || dut.u_desc.chk_decide || dut.u_desc.check_done_q;
  wire [UST_DIM_W-1:0] layer_acc = dut.u_desc.layer_acc;

  // sequencer states as ust_ctl_seq numbers them
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_LOAD_V_REQ = 5'd2;
  localparam [4:0] ST_MF = 5'd5;
  localparam [4:0] ST_MEAS = 5'd7;
  localparam [4:0] ST_SCL = 5'd10;
  localparam [4:0] ST_HV = 5'd11;
  localparam [4:0] ST_G = 5'd12;
  localparam [4:0] ST_GRAM = 5'd13;
  localparam [4:0] ST_VX = 5'd16;
  localparam [2:0] F_CHECK = 3'd2;
  localparam [2:0] F_LOAD_REQ = 3'd3;
  localparam [2:0] F_LOAD = 3'd4;
  localparam [2:0] F_HOLD = 3'd5;

  // states that wait for an op of the array, and those of a running job before its writes
  wire array_wait = state == ST_MF || state == ST_MEAS || state == ST_SCL || state == ST_HV ||
      state == ST_G || state == ST_GRAM || state == ST_VX;
  wire job_run = state >= ST_LOAD_V_REQ && state <= ST_VX;
  wire fetched = fstate == F_LOAD_REQ || fstate == F_LOAD || fstate == F_HOLD;

  always @(posedge clk) begin
    if (rst_n) begin
      a_job_l : assert (!mac_busy || ctl_job_l <= UST_L_MAX);

      // induction helpers
      a_busy_wait : assert (!mac_busy || array_wait);
      a_start_wait : assert (!ctl_mac_start || (array_wait && !mac_busy));
      a_hv_seen : assert (state != ST_HV || !(mac_busy || ctl_mac_start) || !dut.u_seq.mac_seen);
      a_run_ok : assert (!job_run || job_ok);
      a_context : assert (state == ST_IDLE || !job_ok || ctl_job_l <= UST_L_MAX);
      a_check_fetch : assert (!checking || fstate == F_CHECK);
      a_check_pass : assert (!dut.u_desc.check_done_q || dut.u_desc.reason_q != 8'd0 ||
          layer_acc <= UST_L_MAX);
      a_fetched : assert (!fetched || !ahead_ok || layer_acc <= UST_L_MAX);
    end
  end
endmodule
