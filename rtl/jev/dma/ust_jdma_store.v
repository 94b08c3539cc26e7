module ust_jdma_store (
    clk,
    rst_n,
    store_start,
    store_op,
    store_addr,
    jctl_job_m,
    jctl_job_bout,
    jctl_rec_data,
    store_done,
    store_err,
    jout_eig,
    jout_vexp,
    jdma_vec_start,
    jrot_vec_valid,
    jrot_vec_data,
    jdma_vec_credit,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam LEN_W = 8;
  localparam BEATS_W = 11;
  localparam BEAT_BYTES = UST_JEV_AXI_DW / 8;
  localparam BEAT_ELEMS = UST_JEV_AXI_DW / UST_BF_ELEM_W;
  localparam POS_W = 3;
  localparam SEG_W = 4;
  localparam SQ_W = 2 * UST_JEV_DIM_W;
  localparam SLICE_POS_W = 5;
  localparam IDX_W = 4;
  localparam HDR_BYTES = 64;
  localparam REC_BEATS = UST_JEV_REC_W / UST_JEV_AXI_DW;
  localparam ELEM_BYTES = UST_BF_ELEM_W / 8;

  // slice buffer, one entry per credit of the eigenvector stream
  localparam SB_DEPTH = UST_JEV_VEC_CREDITS;
  localparam SB_PTR_W = 2;
  localparam SB_CNT_W = 3;

  // write beat fifo and burst length fifo
  localparam WF_DEPTH = 8;
  localparam WF_PTR_W = 3;
  localparam WF_CNT_W = 4;
  localparam WF_W = UST_JEV_AXI_DW + BEAT_BYTES;
  localparam [WF_CNT_W-1:0] WF_FULL = WF_DEPTH;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SIZE = 2'd1;
  localparam [1:0] ST_SETUP = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  localparam [2:0] SRC_IDLE = 3'd0;
  localparam [2:0] SRC_HDR = 3'd1;
  localparam [2:0] SRC_VAL = 3'd2;
  localparam [2:0] SRC_REC = 3'd3;
  localparam [2:0] SRC_ELEM = 3'd4;
  localparam [2:0] SRC_END = 3'd5;

  input clk;
  input rst_n;
  input store_start;
  input [2:0] store_op;
  // addresses are 64-byte aligned, so the low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  input [ADDR_W-1:0] store_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_JEV_DIM_W-1:0] jctl_job_m;
  input [UST_JEV_DIM_W-1:0] jctl_job_bout;
  input [UST_JEV_REC_W-1:0] jctl_rec_data;
  output reg store_done;
  output reg store_err;
  input [UST_JEV_LIST_W-1:0] jout_eig;
  input [UST_JEV_VEXP_W-1:0] jout_vexp;
  output reg jdma_vec_start;
  input jrot_vec_valid;
  input [UST_JEV_SLICE_W-1:0] jrot_vec_data;
  output reg jdma_vec_credit;
  output [ADDR_W-1:0] m_axi_awaddr;
  output [LEN_W-1:0] m_axi_awlen;
  output m_axi_awvalid;
  input m_axi_awready;
  output [UST_JEV_AXI_DW-1:0] m_axi_wdata;
  output [BEAT_BYTES-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  // only bit 1 of a response marks SLVERR or DECERR
  /* verilator lint_off UNUSEDSIGNAL */
  input [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input m_axi_bvalid;
  output m_axi_bready;

  integer i;
  genvar g;

  reg [1:0] st_state;
  reg [2:0] st_op;
  reg [ADDR_W-1:0] st_base;
  reg [UST_JEV_DIM_W-1:0] st_m;
  reg [UST_JEV_DIM_W-1:0] st_bout;
  reg [SQ_W-1:0] st_elems;
  reg st_err_acc;

  wire st_run = (st_state == ST_RUN);
  wire st_setup = (st_state == ST_SETUP);
  wire st_b_fire = m_axi_bvalid && m_axi_bready;
  wire st_w_fire = m_axi_wvalid && m_axi_wready;
  wire st_wgen_idle;

  // regions of each command
  wire st_vec = (st_op == UST_JCMD_VEC);
  wire st_val = (st_op == UST_JCMD_VAL);
  wire st_two_slices = (st_m > 7'd32);
  wire st_two_hdr = (st_bout > 7'd32);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQ_W-1:0] st_elem_ceil = st_elems + BEAT_ELEMS[SQ_W-1:0] - 1'b1;
  wire [UST_JEV_DIM_W-1:0] st_val_ceil = st_m + BEAT_ELEMS[UST_JEV_DIM_W-1:0] - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATS_W-1:0] st_elem_beats = {
    {(BEATS_W - SQ_W + POS_W) {1'b0}}, st_elem_ceil[SQ_W-1:POS_W]
  };
  wire [IDX_W-1:0] st_val_beats = st_val_ceil[UST_JEV_DIM_W-1:POS_W];
  wire [IDX_W-1:0] st_hdr_beats = st_two_hdr ? 4'd2 : 4'd1;
  wire [IDX_W-1:0] st_beats0_idx = st_vec ? st_hdr_beats : st_val ? st_val_beats :
      REC_BEATS[IDX_W-1:0];
  wire [BEATS_W-1:0] st_beats0 = {{(BEATS_W - IDX_W) {1'b0}}, st_beats0_idx};
  wire [BEATS_W-1:0] st_beats1 = st_vec ? st_elem_beats : {BEATS_W{1'b0}};

  ust_dma_burst u_wgen (
      .clk(clk),
      .rst_n(rst_n),
      .start(st_setup),
      .addr0(st_base),
      .beats0(st_beats0),
      .addr1(st_base + HDR_BYTES),
      .beats1(st_beats1),
      .ax_valid(m_axi_awvalid),
      .ax_ready(m_axi_awready),
      .ax_addr(m_axi_awaddr),
      .ax_len(m_axi_awlen),
      .retire(st_b_fire),
      .idle(st_wgen_idle)
  );

  assign m_axi_bready = st_run;

  // slice buffer of the eigenvector stream
  // one vector of flops rather than an array, which synthesis would take for a memory
  reg [SB_DEPTH*UST_JEV_SLICE_W-1:0] sb_bank;
  reg [SB_PTR_W-1:0] sb_wr;
  reg [SB_PTR_W-1:0] sb_rd;
  reg [SB_CNT_W-1:0] sb_count;
  wire [UST_JEV_SLICE_W-1:0] sb_head = sb_bank[sb_rd*UST_JEV_SLICE_W+:UST_JEV_SLICE_W];
  wire sb_pop;

  always @(posedge clk) begin
    if (jrot_vec_valid) sb_bank[sb_wr*UST_JEV_SLICE_W+:UST_JEV_SLICE_W] <= jrot_vec_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_wr <= {SB_PTR_W{1'b0}};
      sb_rd <= {SB_PTR_W{1'b0}};
      sb_count <= {SB_CNT_W{1'b0}};
      jdma_vec_credit <= 1'b0;
    end else begin
      if (jrot_vec_valid) sb_wr <= sb_wr + 1'b1;
      if (sb_pop) sb_rd <= sb_rd + 1'b1;
      if (jrot_vec_valid && !sb_pop) sb_count <= sb_count + 1'b1;
      else if (!jrot_vec_valid && sb_pop) sb_count <= sb_count - 1'b1;
      jdma_vec_credit <= sb_pop;
    end
  end

  // beat source
  reg [2:0] src_state;
  reg [IDX_W-1:0] src_idx;
  reg [WF_CNT_W-1:0] wf_resv;
  reg [UST_JEV_DIM_W-1:0] el_col;
  reg el_slice;
  reg [SLICE_POS_W:0] el_elem;
  reg [POS_W-1:0] el_pos;

  wire wf_room = (wf_resv < WF_FULL);
  wire src_beat_kind = (src_state == SRC_HDR) || (src_state == SRC_VAL) || (src_state == SRC_REC);
  wire src_beat_op = st_run && src_beat_kind && wf_room;
  wire src_beat_last = (src_idx == st_beats0_idx - 1'b1);

  // segment of the eigenvector elements: ends at a beat, a slice or the last column
  wire [SLICE_POS_W:0] el_upper = st_m[SLICE_POS_W:0] - 6'd32;
  wire [SLICE_POS_W:0] el_count = el_slice ? el_upper : st_two_slices ? 6'd32 : st_m[SLICE_POS_W:0];
  wire [SLICE_POS_W:0] el_room_slice = el_count - el_elem;
  wire [SEG_W-1:0] el_room_beat = BEAT_ELEMS[SEG_W-1:0] - {1'b0, el_pos};
  wire [SEG_W-1:0] el_len = (el_room_slice < {2'd0, el_room_beat}) ? el_room_slice[SEG_W-1:0] :
      el_room_beat;
  wire el_slice_end = (el_room_slice == {2'd0, el_len});
  wire el_col_end = el_slice_end && (el_slice == st_two_slices);
  wire el_last = el_col_end && (el_col == st_bout - 1'b1);
  wire el_beat_end = ({1'b0, el_pos} + el_len == BEAT_ELEMS[SEG_W-1:0]) || el_last;
  wire el_beat_open = (el_pos != {POS_W{1'b0}});
  wire el_step = st_run && (src_state == SRC_ELEM) && (sb_count != {SB_CNT_W{1'b0}}) &&
      (el_beat_open || wf_room);
  assign sb_pop = el_step && el_slice_end;
  wire src_beat_start = src_beat_op || (el_step && !el_beat_open);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_state <= SRC_IDLE;
      src_idx <= {IDX_W{1'b0}};
      el_col <= {UST_JEV_DIM_W{1'b0}};
      el_slice <= 1'b0;
      el_elem <= {(SLICE_POS_W + 1) {1'b0}};
      el_pos <= {POS_W{1'b0}};
      jdma_vec_start <= 1'b0;
    end else begin
      jdma_vec_start <= 1'b0;
      if (st_setup) begin
        src_state <= st_vec ? SRC_HDR : st_val ? SRC_VAL : SRC_REC;
        src_idx <= {IDX_W{1'b0}};
        el_col <= {UST_JEV_DIM_W{1'b0}};
        el_slice <= 1'b0;
        el_elem <= {(SLICE_POS_W + 1) {1'b0}};
        el_pos <= {POS_W{1'b0}};
      end else if (src_beat_op) begin
        src_idx <= src_idx + 1'b1;
        if (src_beat_last) begin
          src_state <= st_vec ? SRC_ELEM : SRC_END;
          jdma_vec_start <= st_vec;
        end
      end else if (el_step) begin
        el_pos <= el_pos + el_len[POS_W-1:0];
        if (el_slice_end) begin
          el_elem  <= {(SLICE_POS_W + 1) {1'b0}};
          el_slice <= el_col_end ? 1'b0 : 1'b1;
          if (el_col_end) el_col <= el_col + 1'b1;
          if (el_last) src_state <= SRC_END;
        end else begin
          el_elem <= el_elem + {2'd0, el_len};
        end
      end
      if (store_done) src_state <= SRC_IDLE;
    end
  end

  // beats of the header, the eigenvalues and the record, with their strobes
  reg [UST_JEV_AXI_DW-1:0] src_beat_data;
  reg [BEAT_BYTES-1:0] src_beat_strb;
  reg [UST_JEV_DIM_W+1:0] src_bytes;
  always @(*) begin
    case (src_state)
      SRC_HDR: begin
        src_beat_data = jout_vexp[src_idx[0]*UST_JEV_AXI_DW+:UST_JEV_AXI_DW];
        src_bytes = {2'd0, st_bout} - {3'd0, src_idx[0], 5'd0};
      end
      SRC_VAL: begin
        src_beat_data = jout_eig[src_idx[POS_W-1:0]*UST_JEV_AXI_DW+:UST_JEV_AXI_DW];
        src_bytes = {st_m, 2'd0} - {src_idx, 5'd0};
      end
      default: begin
        src_beat_data = jctl_rec_data[src_idx[0]*UST_JEV_AXI_DW+:UST_JEV_AXI_DW];
        src_bytes = BEAT_BYTES[UST_JEV_DIM_W+1:0];
      end
    endcase
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      src_beat_strb[i] = (i < src_bytes);
      if (!src_beat_strb[i]) src_beat_data[8*i+:8] = 8'd0;
    end
  end

  // stage 1: the segment's elements at their beat positions, or a whole beat
  reg op_valid_s1;
  reg op_elem_s1;
  reg [UST_CWIDE_W*BEAT_ELEMS-1:0] op_data_s1;
  reg [BEAT_BYTES-1:0] op_strb_s1;
  reg [BEAT_ELEMS-1:0] op_mask_s1;
  reg [UST_BF_EXP_W-1:0] op_exp_s1;
  reg op_beat_end_s1;
  wire [SEG_W-1:0] el_seg_end = {1'b0, el_pos} + el_len;
  wire [UST_CWIDE_W*BEAT_ELEMS-1:0] sel_elem;
  generate
    for (g = 0; g < BEAT_ELEMS; g = g + 1) begin : g_sel
      wire [SLICE_POS_W-1:0] sel_src = el_elem[SLICE_POS_W-1:0] + g - {2'd0, el_pos};
      assign sel_elem[g*UST_CWIDE_W+:UST_CWIDE_W] = sb_head[sel_src*UST_CWIDE_W+:UST_CWIDE_W];
    end
  endgenerate

  always @(posedge clk) begin
    op_elem_s1 <= !src_beat_op;
    op_strb_s1 <= src_beat_strb;
    op_exp_s1 <= jout_vexp[el_col[UST_JEV_COL_W-1:0]*UST_BF_EXP_W+:UST_BF_EXP_W];
    op_beat_end_s1 <= src_beat_op || el_beat_end;
    for (i = 0; i < BEAT_ELEMS; i = i + 1) begin
      op_mask_s1[i] <= (i >= el_pos) && (i < el_seg_end);
      if (src_beat_op)
        op_data_s1[i*UST_CWIDE_W+:UST_CWIDE_W] <= (i < BEAT_ELEMS / 2) ?
            src_beat_data[i*UST_CWIDE_W+:UST_CWIDE_W] : {UST_CWIDE_W{1'b0}};
      else
        op_data_s1[i*UST_CWIDE_W+:UST_CWIDE_W] <= ((i >= el_pos) && (i < el_seg_end)) ?
            sel_elem[i*UST_CWIDE_W+:UST_CWIDE_W] : {UST_CWIDE_W{1'b0}};
    end
  end

  // stages 2 and 3: wide to block-floating by the column's exponent, in two cycles
  wire [UST_JEV_AXI_DW-1:0] conv_bf;
  generate
    for (g = 0; g < BEAT_ELEMS; g = g + 1) begin : g_conv
      ust_jdma_conv u_re (
          .clk(clk),
          .a(op_data_s1[g*UST_CWIDE_W+:UST_WIDE_W]),
          .exp(op_exp_s1),
          .mant(conv_bf[g*UST_BF_ELEM_W+:UST_BF_MANT_W])
      );
      ust_jdma_conv u_im (
          .clk(clk),
          .a(op_data_s1[g*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .exp(op_exp_s1),
          .mant(conv_bf[g*UST_BF_ELEM_W+UST_BF_MANT_W+:UST_BF_MANT_W])
      );
    end
  endgenerate

  reg op_valid_s2;
  reg op_elem_s2;
  reg [UST_JEV_AXI_DW-1:0] op_data_s2;
  reg [BEAT_BYTES-1:0] op_strb_s2;
  reg [BEAT_ELEMS-1:0] op_mask_s2;
  reg op_beat_end_s2;

  always @(posedge clk) begin
    op_elem_s2 <= op_elem_s1;
    op_data_s2 <= op_data_s1[UST_JEV_AXI_DW-1:0];
    op_strb_s2 <= op_strb_s1;
    op_mask_s2 <= op_mask_s1;
    op_beat_end_s2 <= op_beat_end_s1;
  end

  reg op_valid_s3;
  reg [UST_JEV_AXI_DW-1:0] op_data_s3;
  reg [BEAT_BYTES-1:0] op_strb_s3;
  reg op_beat_end_s3;

  always @(posedge clk) begin
    op_beat_end_s3 <= op_beat_end_s2;
    if (op_elem_s2) begin
      for (i = 0; i < BEAT_ELEMS; i = i + 1) begin
        // parts outside the segment were zeroed ahead of the conversion, which keeps them zero
        op_data_s3[i*UST_BF_ELEM_W+:UST_BF_ELEM_W] <= conv_bf[i*UST_BF_ELEM_W+:UST_BF_ELEM_W];
        op_strb_s3[i*ELEM_BYTES+:ELEM_BYTES] <= {ELEM_BYTES{op_mask_s2[i]}};
      end
    end else begin
      op_data_s3 <= op_data_s2;
      op_strb_s3 <= op_strb_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_valid_s2 <= 1'b0;
      op_valid_s3 <= 1'b0;
    end else begin
      op_valid_s1 <= src_beat_op || el_step;
      op_valid_s2 <= op_valid_s1;
      op_valid_s3 <= op_valid_s2;
    end
  end

  // stage 4: beat assembly, segments of one beat merged by their strobes
  reg [UST_JEV_AXI_DW-1:0] acc_data;
  reg [BEAT_BYTES-1:0] acc_strb;
  wire [UST_JEV_AXI_DW-1:0] asm_data = acc_data | op_data_s3;
  wire [BEAT_BYTES-1:0] asm_strb = acc_strb | op_strb_s3;
  wire wf_push = op_valid_s3 && op_beat_end_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_data <= {UST_JEV_AXI_DW{1'b0}};
      acc_strb <= {BEAT_BYTES{1'b0}};
    end else if (wf_push) begin
      acc_data <= {UST_JEV_AXI_DW{1'b0}};
      acc_strb <= {BEAT_BYTES{1'b0}};
    end else if (op_valid_s3) begin
      acc_data <= asm_data;
      acc_strb <= asm_strb;
    end
  end

  // write beat fifo, room reserved when a beat starts
  reg [WF_W-1:0] wf_entry[0:WF_DEPTH-1];
  reg [WF_PTR_W-1:0] wf_wr;
  reg [WF_PTR_W-1:0] wf_rd;
  reg [WF_CNT_W-1:0] wf_count;
  wire [WF_W-1:0] wf_head = wf_entry[wf_rd];

  always @(posedge clk) begin
    if (wf_push) wf_entry[wf_wr] <= {asm_data, asm_strb};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_wr <= {WF_PTR_W{1'b0}};
      wf_rd <= {WF_PTR_W{1'b0}};
      wf_count <= {WF_CNT_W{1'b0}};
      wf_resv <= {WF_CNT_W{1'b0}};
    end else begin
      if (wf_push) wf_wr <= wf_wr + 1'b1;
      if (st_w_fire) wf_rd <= wf_rd + 1'b1;
      if (wf_push && !st_w_fire) wf_count <= wf_count + 1'b1;
      else if (!wf_push && st_w_fire) wf_count <= wf_count - 1'b1;
      if (src_beat_start && !st_w_fire) wf_resv <= wf_resv + 1'b1;
      else if (!src_beat_start && st_w_fire) wf_resv <= wf_resv - 1'b1;
    end
  end

  // burst lengths and W bursts
  wire wlen_open;
  ust_jdma_wlen u_wlen (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(m_axi_awvalid),
      .aw_ready(m_axi_awready),
      .aw_len(m_axi_awlen),
      .w_fire(st_w_fire),
      .w_open(wlen_open),
      .w_last(m_axi_wlast)
  );

  assign m_axi_wvalid = (wf_count != {WF_CNT_W{1'b0}}) && wlen_open;
  assign m_axi_wdata  = wf_head[WF_W-1:BEAT_BYTES];
  assign m_axi_wstrb  = wf_head[BEAT_BYTES-1:0];

  // command control
  wire st_finish = st_run && (src_state == SRC_END) && st_wgen_idle &&
      (wf_count == {WF_CNT_W{1'b0}}) && !op_valid_s1 && !op_valid_s2 && !op_valid_s3;

  always @(posedge clk) begin
    if (st_state == ST_IDLE && store_start) begin
      st_base <= {store_addr[ADDR_W-1:6], 6'd0};
      st_m <= jctl_job_m;
      st_bout <= jctl_job_bout;
    end
    if (st_state == ST_SIZE) st_elems <= st_m * st_bout;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state <= ST_IDLE;
      st_op <= UST_JCMD_REC;
      st_err_acc <= 1'b0;
      store_done <= 1'b0;
      store_err <= 1'b0;
    end else begin
      store_done <= 1'b0;
      case (st_state)
        ST_IDLE: begin
          if (store_start) begin
            st_state <= ST_SIZE;
            st_op <= store_op;
            st_err_acc <= 1'b0;
          end
        end
        ST_SIZE:  st_state <= ST_SETUP;
        ST_SETUP: st_state <= ST_RUN;
        default: begin
          if (st_finish) begin
            st_state   <= ST_IDLE;
            store_done <= 1'b1;
            store_err  <= st_err_acc;
          end
        end
      endcase
      if (st_b_fire && m_axi_bresp[1]) st_err_acc <= 1'b1;
    end
  end

endmodule
