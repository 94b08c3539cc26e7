module ust_ctl_formal (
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
    mac_done,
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
    pwr_scale_split,
    mark_push,
    mark_comp,
    probe
);
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  `include "ust_regs.vh"

  localparam DEPTH = 32;
  localparam Q_W = 26;
  localparam COMP_W = 38;
  localparam STW_W = 22;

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
  input mac_done;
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
  input mark_push;
  input mark_comp;
  input [4:0] probe;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire ctl_dma_rd_start;
  wire [2:0] ctl_dma_rd_cmd;
  wire [31:0] ctl_dma_rd_addr;

  ust_ctl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(),
      .ctl_job_m(),
      .ctl_job_k(),
      .ctl_job_l(),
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
      .ctl_dma_rd_start(ctl_dma_rd_start),
      .ctl_dma_rd_cmd(ctl_dma_rd_cmd),
      .ctl_dma_rd_addr(ctl_dma_rd_addr),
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
      .ctl_mac_start(),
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

  // sequencer side, inside the block
  wire seq_pop = dut.seq_q_pop;
  wire seq_retire = dut.seq_comp_push;
  wire [COMP_W-1:0] seq_comp = dut.seq_comp_data;
  wire [Q_W-1:0] q_head = dut.q_head;

  // register port model, one write and one read at a time
  reg aw_have;
  reg [9:0] aw_word;
  reg w_have;
  reg [31:0] w_data;
  reg [3:0] w_strb;
  reg b_wait;
  reg b_is_push;
  reg b_push_ok;
  reg ar_have;
  reg [9:0] ar_word;
  reg r_wait;
  reg r_check;
  reg [31:0] r_expect;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // queue and completion levels as the register map defines them
  reg [5:0] q_level;
  reg [5:0] c_level;

  wire wr_exec = aw_have && w_have;
  wire [31:0] w_mask = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};
  wire [31:0] w_value = w_data & w_mask;
  wire push_write = wr_exec && (aw_word == UST_REG_PUSH[11:2]) && (w_strb != 4'd0);
  wire push_ok = push_write && (q_level != DEPTH) && (w_value[5:0] == 6'd0);
  wire [Q_W-1:0] push_addr = w_value[31:6];

  wire rd_exec = ar_have;
  wire comp_read = rd_exec && (ar_word == UST_REG_COMP_POP[11:2]);
  wire comp_take = comp_read && (c_level != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_have <= 1'b0;
      w_have <= 1'b0;
      b_wait <= 1'b0;
      ar_have <= 1'b0;
      r_wait <= 1'b0;
      q_level <= 0;
      c_level <= 0;
    end else begin
      if (aw_fire) begin
        aw_have <= 1'b1;
        aw_word <= s_axil_awaddr[11:2];
      end
      if (w_fire) begin
        w_have <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (wr_exec) begin
        aw_have <= 1'b0;
        w_have <= 1'b0;
        b_wait <= 1'b1;
        b_is_push <= push_write;
        b_push_ok <= push_ok;
      end else if (b_fire) begin
        b_wait <= 1'b0;
      end

      if (ar_fire) begin
        ar_have <= 1'b1;
        ar_word <= s_axil_araddr[11:2];
      end
      if (rd_exec) begin
        ar_have <= 1'b0;
        r_wait <= 1'b1;
      end else if (r_fire) begin
        r_wait <= 1'b0;
      end

      q_level <= q_level + push_ok - seq_pop;
      c_level <= c_level + seq_retire - comp_take;
    end
  end

  // tracked descriptor address, from its PUSH write to the sequencer
  reg qt_live;
  reg qt_gone;
  reg qt_taken;
  reg [Q_W-1:0] qt_addr;
  reg [5:0] qt_ahead;
  wire qt_take = !qt_live && !qt_gone && mark_push && push_ok;
  wire qt_out = qt_live && seq_pop && (qt_ahead == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      qt_live  <= 1'b0;
      qt_gone  <= 1'b0;
      qt_taken <= 1'b0;
    end else begin
      qt_taken <= qt_out;
      if (qt_take) begin
        qt_live <= 1'b1;
        qt_addr <= push_addr;
        qt_ahead <= q_level - seq_pop;
      end else if (qt_out) begin
        qt_live <= 1'b0;
        qt_gone <= 1'b1;
      end else if (qt_live && seq_pop) begin
        qt_ahead <= qt_ahead - 1'b1;
      end
    end
  end

  // tracked completion, from the sequencer to the COMP_STATUS and COMP_POP reads
  reg ct_live;
  reg ct_gone;
  reg [COMP_W-1:0] ct_data;
  reg [5:0] ct_ahead;
  wire ct_take = !ct_live && !ct_gone && mark_comp && seq_retire;
  wire ct_head = ct_live && (ct_ahead == 0);
  wire ct_out = ct_head && comp_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      ct_live <= 1'b0;
      ct_gone <= 1'b0;
    end else begin
      if (ct_take) begin
        ct_live <= 1'b1;
        ct_data <= seq_comp;
        ct_ahead <= c_level - comp_take;
      end else if (ct_out) begin
        ct_live <= 1'b0;
        ct_gone <= 1'b1;
      end else if (ct_live && comp_take) begin
        ct_ahead <= ct_ahead - 1'b1;
      end
    end
  end

  // expected read data, where the model knows it
  always @(posedge clk) begin
    if (!rst_n) begin
      r_check <= 1'b0;
    end else if (rd_exec) begin
      r_check <= 1'b0;
      if (ar_word == UST_REG_QLEVEL[11:2]) begin
        r_check  <= 1'b1;
        r_expect <= {26'd0, q_level};
      end
      if (ar_word == UST_REG_COMP_POP[11:2] && (c_level == 0 || ct_head)) begin
        r_check  <= 1'b1;
        r_expect <= (c_level == 0) ? 32'd0 : {1'b1, 15'd0, ct_data[COMP_W-1:STW_W]};
      end
      if (ar_word == UST_REG_COMP_STATUS[11:2] && (c_level == 0 || ct_head)) begin
        r_check  <= 1'b1;
        r_expect <= (c_level == 0) ? 32'd0 : {10'd0, ct_data[STW_W-1:0]};
      end
    end
  end

  // refused push, sampled at a free queue index
  reg refused_q;
  reg popped_q;
  reg [4:0] probe_q;
  reg [Q_W-1:0] probe_entry_q;
  reg [5:0] level_q;

  always @(posedge clk) begin
    refused_q <= rst_n && push_write && !push_ok;
    popped_q <= seq_pop;
    probe_q <= probe;
    probe_entry_q <= dut.u_queue.entry[probe];
    level_q <= dut.q_level;
  end

  // read commands: done only for one that is open, and reads of the next job since the hand-over
  reg rd_open;
  reg job_live;
  reg ahead_read;
  wire load_v_start = ctl_dma_rd_start && ctl_dma_rd_cmd == UST_DCMD_LOAD_V;
  wire [4:0] seq_state = dut.u_seq.state;
  wire run_reading = seq_state == 5'd1 || seq_state == 5'd2 || seq_state == 5'd3;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= 1'b0;
      job_live <= 1'b0;
      ahead_read <= 1'b0;
    end else begin
      if (ctl_dma_rd_start) rd_open <= 1'b1;
      else if (dma_rd_done) rd_open <= 1'b0;
      if (dut.seq_promote) job_live <= 1'b1;
      else if (seq_retire) job_live <= 1'b0;
      if (dut.seq_promote) ahead_read <= 1'b0;
      else if (ctl_dma_rd_start && !load_v_start && job_live) ahead_read <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) assume (!dma_rd_done || rd_open);
  end

  wire [4:0] qt_slot = dut.u_queue.rd_ptr + qt_ahead[4:0];
  wire [4:0] ct_slot = dut.u_comp.rd_ptr + ct_ahead[4:0];

  always @(posedge clk) begin
    if (rst_n) begin
      // push accepted exactly as the register map says, and answered so
      a_push : assert (dut.reg_q_push == push_ok);
      a_push_addr : assert (!push_ok || dut.reg_q_addr == push_addr);
      a_push_resp : assert (!(s_axil_bvalid && b_is_push) || s_axil_bresp == (b_push_ok ? 2'b00 : 2'b10));
      a_refused_entry : assert (!refused_q || dut.u_queue.entry[probe_q] == probe_entry_q);
      a_refused_level : assert (!refused_q || dut.q_level == level_q - popped_q);

      // levels in range, and never a take from an empty queue or an add to a full FIFO
      a_q_level : assert (dut.q_level == q_level && q_level <= DEPTH);
      a_c_level : assert (dut.comp_level == c_level && c_level <= DEPTH);
      a_q_pop : assert (!seq_pop || q_level != 0);
      a_c_push : assert (!seq_retire || c_level != DEPTH);
      a_c_pop : assert (dut.reg_comp_pop == comp_take);

      // queue order, up to the descriptor read of the job
      a_q_order : assert (!qt_out || q_head == qt_addr);
      a_q_fetch : assert (!qt_taken || (ctl_dma_rd_start && ctl_dma_rd_cmd == UST_DCMD_DESC &&
          ctl_dma_rd_addr == {qt_addr, 6'd0}));
      a_q_ahead : assert (!qt_live || qt_ahead < q_level);

      // completion order, as software reads it
      a_c_ahead : assert (!ct_live || ct_ahead < c_level);
      a_read : assert (!(s_axil_rvalid && r_check) || s_axil_rdata == r_expect);

      // no read of the running job after a read of the next one
      a_reads_in_job_order : assert (!load_v_start || (job_live && !ahead_read));

`ifndef FORMAL_NO_HELPERS
      // induction helpers
      a_aw : assert (dut.u_regs.aw_full == aw_have && (!aw_have || dut.u_regs.aw_addr_q == aw_word));
      a_w : assert (dut.u_regs.w_full == w_have && (!w_have || (dut.u_regs.w_data_q == w_data &&
          dut.u_regs.w_strb_q == w_strb)));
      a_b : assert (dut.u_regs.bvalid_q == b_wait && (!b_wait || (!aw_have && !w_have)));
      a_ar : assert (dut.u_regs.ar_full == ar_have && (!ar_have || dut.u_regs.ar_addr_q == ar_word));
      a_r : assert (dut.u_regs.rvalid_q == r_wait && (!r_wait || !ar_have));
      a_q_slot : assert (!qt_live || dut.u_queue.entry[qt_slot] == qt_addr);
      a_c_slot : assert (!ct_live || dut.u_comp.entry[ct_slot] == ct_data);
      a_q_ptrs : assert (dut.u_queue.wr_ptr == dut.u_queue.rd_ptr + q_level[4:0]);
      a_c_ptrs : assert (dut.u_comp.wr_ptr == dut.u_comp.rd_ptr + c_level[4:0]);
      a_job_live : assert (job_live == (seq_state != 5'd0));
      a_rd_open : assert (dut.u_seq.dma_busy == (rd_open || dut.u_seq.dma_start_q));
      a_run_flag : assert (!run_reading || !dut.u_seq.run_reads_done);
      a_ahead_read : assert (!ahead_read || !run_reading);
      a_fetch_waits : assert (!run_reading || dut.u_seq.fstate == 3'd0);
      a_busy_owner : assert (!dut.u_seq.dma_busy || (dut.u_seq.dma_fetch_owned ?
          (dut.u_seq.fstate == 3'd1 || dut.u_seq.fstate == 3'd4) : seq_state == 5'd3));
`endif
    end
  end

  // reachability of the checked cases
  always @(posedge clk) begin
    if (rst_n) begin
      c_misaligned : cover (refused_q && dut.q_level == 0);
      c_fetch : cover (qt_taken);
      c_comp_read : cover (s_axil_rvalid && r_check && ct_gone && r_expect[31]);
      c_status_read : cover (s_axil_rvalid && r_check && ct_live && r_expect[3:0] != 4'd0);
    end
  end

endmodule
