module ust_jdma_checker (
    clk,
    rst_n,
    jctl_cmd_valid,
    jdma_cmd_ready,
    jctl_cmd_op,
    jdma_cmd_done,
    jdma_mem_we,
    jdma_vec_start,
    jrot_vec_valid,
    jdma_vec_credit,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awid,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awlock,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arid,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arlock,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    wlen_count,
    wlen_open
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"

  localparam OUT_MAX = 8;
  localparam BEAT_BYTES = UST_JEV_AXI_DW / 8;

  input clk;
  input rst_n;
  input jctl_cmd_valid;
  input jdma_cmd_ready;
  input [2:0] jctl_cmd_op;
  input jdma_cmd_done;
  input jdma_mem_we;
  input jdma_vec_start;
  input jrot_vec_valid;
  input jdma_vec_credit;
  input [31:0] m_axi_awaddr;
  input [7:0] m_axi_awlen;
  input [2:0] m_axi_awsize;
  input [1:0] m_axi_awburst;
  input [3:0] m_axi_awid;
  input [3:0] m_axi_awcache;
  input [2:0] m_axi_awprot;
  input m_axi_awlock;
  input m_axi_awvalid;
  input m_axi_awready;
  input [UST_JEV_AXI_DW-1:0] m_axi_wdata;
  input [BEAT_BYTES-1:0] m_axi_wstrb;
  input m_axi_wlast;
  input m_axi_wvalid;
  input m_axi_wready;
  input m_axi_bvalid;
  input m_axi_bready;
  input [31:0] m_axi_araddr;
  input [7:0] m_axi_arlen;
  input [2:0] m_axi_arsize;
  input [1:0] m_axi_arburst;
  input [3:0] m_axi_arid;
  input [3:0] m_axi_arcache;
  input [2:0] m_axi_arprot;
  input m_axi_arlock;
  input m_axi_arvalid;
  input m_axi_arready;
  input m_axi_rlast;
  input m_axi_rvalid;
  input m_axi_rready;
  input [3:0] wlen_count;
  input wlen_open;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_last = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // verilog_format: off
  // master quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
      && !m_axi_bready && !m_axi_rready);

  // requests held until taken, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready
      |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready
      |=> m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready
      |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) && $stable(m_axi_wlast));

  // burst shape: INCR, full width, at most 16 beats, inside one 4 KB page
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 16
      && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awid == 0
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 0 && !m_axi_awlock
      && m_axi_awaddr[4:0] == 0
      && {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[3:0] + 5'd1, 5'd0} <= 13'd4096);
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 16
      && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arid == 0
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 0 && !m_axi_arlock
      && m_axi_araddr[4:0] == 0
      && {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[3:0] + 5'd1, 5'd0} <= 13'd4096);

  // bytes without a strobe are driven as zero
  logic [UST_JEV_AXI_DW-1:0] strobe_bits;
  always_comb
    for (int i = 0; i < BEAT_BYTES; i++) strobe_bits[8*i+:8] = {8{m_axi_wstrb[i]}};
  a_w_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid
      |-> (m_axi_wdata & ~strobe_bits) == 0);

  // at most eight bursts outstanding on each stream
  logic [4:0] reads_out;
  logic [4:0] writes_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out  <= '0;
      writes_out <= '0;
    end else begin
      reads_out  <= reads_out + ar_fire - r_last;
      writes_out <= writes_out + aw_fire - b_fire;
    end
  end
  a_reads_out :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= OUT_MAX);
  a_writes_out :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= OUT_MAX);
  a_wlen_count :
  assert property (@(posedge clk) disable iff (!rst_n) wlen_count <= OUT_MAX);

  // W bursts follow the AW lengths in order, WLAST on the last beat of each
  logic [3:0] len_model[16];
  logic [3:0] len_rd;
  logic [4:0] len_count;
  logic [3:0] w_beat;
  logic aw_shown;
  wire aw_new = m_axi_awvalid && !aw_shown;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_rd <= '0;
      len_count <= '0;
      w_beat <= '0;
      aw_shown <= 1'b0;
    end else begin
      aw_shown <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) len_model[len_rd+len_count[3:0]] <= m_axi_awlen[3:0];
      if (w_fire && m_axi_wlast) begin
        len_rd <= len_rd + 1'b1;
        w_beat <= '0;
      end else if (w_fire) begin
        w_beat <= w_beat + 1'b1;
      end
      len_count <= len_count + aw_new - (w_fire && m_axi_wlast);
    end
  end
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> len_count != 0);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire
      |-> m_axi_wlast == (w_beat == len_model[len_rd]));
  a_w_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |=> wlen_open);
  a_w_owes_none :
  assert property (@(posedge clk) disable iff (!rst_n) !wlen_open |-> len_count == 0);

  // commands one at a time; the column store is written only by a load
  logic cmd_open;
  logic load_open;
  logic vec_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open  <= 1'b0;
      load_open <= 1'b0;
      vec_open  <= 1'b0;
    end else begin
      if (jctl_cmd_valid && jdma_cmd_ready) begin
        cmd_open  <= 1'b1;
        load_open <= jctl_cmd_op == UST_JCMD_LOAD;
        vec_open  <= jctl_cmd_op == UST_JCMD_VEC;
      end else if (jdma_cmd_done) begin
        cmd_open  <= 1'b0;
        load_open <= 1'b0;
        vec_open  <= 1'b0;
      end
    end
  end
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) jdma_cmd_done |-> cmd_open);
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jdma_cmd_ready |-> !cmd_open);
  a_mem_load :
  assert property (@(posedge clk) disable iff (!rst_n) jdma_mem_we |-> load_open);
  a_vec_start :
  assert property (@(posedge clk) disable iff (!rst_n) jdma_vec_start |-> vec_open);

  // eigenvector slices within the credits
  logic [3:0] vec_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vec_held <= '0;
    else vec_held <= vec_held + jrot_vec_valid - jdma_vec_credit;
  end
  a_vec_credit :
  assert property (@(posedge clk) disable iff (!rst_n) vec_held <= UST_JEV_VEC_CREDITS);
  a_vec_in_store :
  assert property (@(posedge clk) disable iff (!rst_n) jrot_vec_valid |-> vec_open);
  // verilog_format: on

endmodule
