module ust_jctl_formal (
    clk,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_rready,
    jdma_cmd_ready,
    jdma_cmd_done,
    jdma_cmd_err,
    jdma_desc_data,
    jout_done,
    mark
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"

  localparam DEPTH = 16;
  localparam Q_W = 26;

  input clk;
  input [11:0] s_axil_awaddr;
  input s_axil_awvalid;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  input s_axil_wvalid;
  input s_axil_bready;
  input [11:0] s_axil_araddr;
  input s_axil_arvalid;
  input s_axil_rready;
  input jdma_cmd_ready;
  input jdma_cmd_done;
  input jdma_cmd_err;
  input [UST_JEV_DESC_W-1:0] jdma_desc_data;
  input jout_done;
  input mark;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire jctl_cmd_valid;
  wire [2:0] jctl_cmd_op;
  wire [31:0] jctl_cmd_addr;
  wire jctl_run_start;

  // results of the DMA and the core are cut, only their handshakes are free
  ust_jctl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'd0),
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
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(),
      .s_axil_rdata(),
      .s_axil_rresp(),
      .s_axil_rvalid(),
      .s_axil_rready(s_axil_rready),
      .irq(),
      .jctl_cmd_valid(jctl_cmd_valid),
      .jdma_cmd_ready(jdma_cmd_ready),
      .jctl_cmd_op(jctl_cmd_op),
      .jctl_cmd_addr(jctl_cmd_addr),
      .jctl_job_m(),
      .jctl_job_bout(),
      .jctl_rec_data(),
      .jdma_cmd_done(jdma_cmd_done),
      .jdma_cmd_err(jdma_cmd_err),
      .jdma_desc_data(jdma_desc_data),
      .jdma_load_emax(8'd0),
      .jdma_load_not_psd(1'b0),
      .jctl_run_start(jctl_run_start),
      .jctl_job_sweeps(),
      .jctl_job_tau(),
      .jctl_job_bmax(),
      .jctl_job_frac(),
      .jseq_sweeps_run(4'd0),
      .jseq_rotations(11'd0),
      .jseq_ratio(32'd0),
      .jseq_converged(1'b0),
      .jout_done(jout_done),
      .jout_bout(7'd1),
      .jout_fraction(32'd0),
      .jout_rank_deficient(1'b0)
  );

  wire push = dut.reg_q_push;
  wire [Q_W-1:0] push_addr = dut.reg_q_addr;
  wire take = dut.seq_q_pop;
  wire comp_push = dut.seq_comp_push;
  wire [4:0] level = dut.q_level;

  // the DMA answers only the command it took, and the core only a run it was given
  reg cmd_open;
  reg run_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_open <= 1'b0;
      run_open <= 1'b0;
    end else begin
      if (jctl_cmd_valid && jdma_cmd_ready) cmd_open <= 1'b1;
      else if (jdma_cmd_done) cmd_open <= 1'b0;
      if (jctl_run_start) run_open <= 1'b1;
      else if (jout_done) run_open <= 1'b0;
    end
  end
  always @(*) begin
    if (rst_n) begin
      m_done : assume (!jdma_cmd_done || (cmd_open && !(jctl_cmd_valid && jdma_cmd_ready)));
      m_ready : assume (!jdma_cmd_ready || !cmd_open);
      m_core : assume (!jout_done || run_open);
    end
  end

  // reference level and one tracked descriptor address
  reg [4:0] ref_level;
  reg track_live;
  reg track_taken;
  reg [Q_W-1:0] track_addr;
  reg [4:0] track_ahead;
  wire track_take = !track_live && mark && push;
  wire track_out = track_live && take && track_ahead == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_level   <= 0;
      track_live  <= 1'b0;
      track_taken <= 1'b0;
    end else begin
      ref_level   <= ref_level + push - take;
      track_taken <= track_out;
      if (track_take) begin
        track_live  <= 1'b1;
        track_addr  <= push_addr;
        track_ahead <= ref_level - take;
      end else if (track_out) begin
        track_live <= 1'b0;
      end else if (track_live && take) begin
        track_ahead <= track_ahead - 1'b1;
      end
    end
  end

  wire [3:0] state = dut.u_seq.seq_state;
  wire cmd_state = state == 4'd1 || state == 4'd3 || state == 4'd6 || state == 4'd7 ||
      state == 4'd8;

  // one job in flight, from its take to its completion
  reg job_open;
  always @(posedge clk) begin
    if (!rst_n) job_open <= 1'b0;
    else if (take) job_open <= 1'b1;
    else if (comp_push) job_open <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_level : assert (level == ref_level && level <= DEPTH);
      a_push_room : assert (!push || level != DEPTH);
      // the tracked entry is taken after every older one and fetched from its own address
      a_order :
      assert (!track_taken || (jctl_cmd_valid && jctl_cmd_op == UST_JCMD_DESC &&
          jctl_cmd_addr == {track_addr, 6'd0}));
      // jobs run one at a time and each is retired once
      a_single : assert (!(take && job_open));
      a_retire_once : assert (!comp_push || job_open);
      a_busy : assert (dut.seq_busy == job_open);
      a_comp_room : assert (!comp_push || !dut.comp_full);
      a_cmd_single : assert (!(jctl_cmd_valid && cmd_open));

`ifndef FORMAL_NO_HELPERS
      a_h_ptrs : assert (dut.u_queue.wr_ptr == dut.u_queue.rd_ptr + level[3:0]);
      a_h_slot :
      assert (!track_live || dut.u_queue.entry[dut.u_queue.rd_ptr+track_ahead[3:0]] == track_addr);
      a_h_ahead : assert (!track_live || track_ahead < level);
      a_h_taken : assert (!track_taken || dut.u_seq.job_desc_addr == {track_addr, 6'd0});
      a_h_taken_state : assert (!track_taken || dut.u_seq.seq_state == 4'd1);
      a_h_open : assert (cmd_open == dut.u_seq.seq_cmd_sent);
      a_h_cmd : assert (cmd_state ? (jctl_cmd_valid ^ cmd_open) : (!jctl_cmd_valid && !cmd_open));
      a_h_run : assert (!(run_open || jctl_run_start) || dut.u_seq.seq_state == 4'd5);
      a_h_core : assert (dut.u_seq.seq_state != 4'd5 || run_open || jctl_run_start);
`endif
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_order : cover (track_taken && level > 2);
      c_retire : cover (comp_push && dut.comp_level == 2);
    end
  end

endmodule
