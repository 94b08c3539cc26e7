module ust_jdma_load (
    clk,
    rst_n,
    load_start,
    load_desc,
    load_addr,
    jctl_job_m,
    load_done,
    load_err,
    jdma_desc_data,
    jdma_load_emax,
    jdma_load_not_psd,
    jdma_mem_we,
    jdma_mem_addr,
    jdma_mem_data,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam LEN_W = 8;
  localparam BEATS_W = 11;
  localparam BEAT_ELEMS = UST_JEV_AXI_DW / UST_BF_ELEM_W;
  localparam POS_W = 3;
  localparam SEG_W = 4;
  localparam HDR_BEATS = 2;
  localparam SQ_W = 2 * UST_JEV_DIM_W;
  localparam SLICE_POS_W = 5;
  localparam EMAX_STAGES = 3;
  localparam [UST_BF_EXP_W-1:0] EXP_FLOOR = 8'h80;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SIZE = 3'd1;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;

  input clk;
  input rst_n;
  input load_start;
  input load_desc;
  // addresses are 64-byte aligned, so the low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  input [ADDR_W-1:0] load_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_JEV_DIM_W-1:0] jctl_job_m;
  output reg load_done;
  output reg load_err;
  output reg [UST_JEV_DESC_W-1:0] jdma_desc_data;
  output reg [UST_BF_EXP_W-1:0] jdma_load_emax;
  output reg jdma_load_not_psd;
  output reg jdma_mem_we;
  output reg [UST_JEV_MADDR_W-1:0] jdma_mem_addr;
  output reg [UST_JEV_SLICE_W-1:0] jdma_mem_data;
  output [ADDR_W-1:0] m_axi_araddr;
  output [LEN_W-1:0] m_axi_arlen;
  output m_axi_arvalid;
  input m_axi_arready;
  input [UST_JEV_AXI_DW-1:0] m_axi_rdata;
  // only bit 1 of a response marks SLVERR or DECERR
  /* verilator lint_off UNUSEDSIGNAL */
  input [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  integer i;
  genvar g;

  reg [2:0] ld_state;
  reg ld_desc;
  reg [ADDR_W-1:0] ld_addr;
  reg [UST_JEV_DIM_W-1:0] ld_m;
  reg [SQ_W-1:0] ld_elems;
  reg [BEATS_W-1:0] ld_beat_count;
  reg ld_err_acc;

  wire ld_run = (ld_state == ST_RUN);
  wire ld_r_fire = m_axi_rvalid && m_axi_rready;
  wire ld_rgen_idle;

  // descriptor or header and rows
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQ_W-1:0] ld_elem_ceil = ld_elems + BEAT_ELEMS[SQ_W-1:0] - 1'b1;
  wire [BEATS_W-1:0] ld_elem_beats = {
    {(BEATS_W - SQ_W + POS_W) {1'b0}}, ld_elem_ceil[SQ_W-1:POS_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATS_W-1:0] ld_total_beats = HDR_BEATS[BEATS_W-1:0] + (ld_desc ? {BEATS_W{1'b0}} :
      ld_elem_beats);

  ust_dma_burst u_rgen (
      .clk(clk),
      .rst_n(rst_n),
      .start(ld_state == ST_SETUP),
      .addr0(ld_addr),
      .beats0(ld_total_beats),
      .addr1({ADDR_W{1'b0}}),
      .beats1({BEATS_W{1'b0}}),
      .ax_valid(m_axi_arvalid),
      .ax_ready(m_axi_arready),
      .ax_addr(m_axi_araddr),
      .ax_len(m_axi_arlen),
      .retire(ld_r_fire && m_axi_rlast),
      .idle(ld_rgen_idle)
  );

  // header of row exponents, rows at or past M never win the maximum
  reg [UST_BF_EXP_W-1:0] hdr_exp[0:UST_JEV_COLS-1];
  reg [UST_BF_EXP_W-1:0] emax_s1[0:15];
  reg [UST_BF_EXP_W-1:0] emax_s2[0:3];
  reg [EMAX_STAGES:0] emax_valid;
  wire hdr_beat = ld_run && !ld_desc && (ld_beat_count < HDR_BEATS[BEATS_W-1:0]);
  wire hdr_last = hdr_beat && ld_r_fire && (ld_beat_count == HDR_BEATS[BEATS_W-1:0] - 1'b1);

  function [UST_BF_EXP_W-1:0] smax;
    input [UST_BF_EXP_W-1:0] a;
    input [UST_BF_EXP_W-1:0] b;
    begin
      smax = ($signed(a) > $signed(b)) ? a : b;
    end
  endfunction

  function [UST_BF_EXP_W-1:0] smax4;
    input [4*UST_BF_EXP_W-1:0] v;
    begin
      smax4 = smax(smax(v[7:0], v[15:8]), smax(v[23:16], v[31:24]));
    end
  endfunction

  always @(posedge clk) begin
    if (hdr_beat && ld_r_fire) begin
      for (i = 0; i < UST_JEV_COLS / HDR_BEATS; i = i + 1) begin
        if (ld_beat_count[0]) hdr_exp[i+UST_JEV_COLS/HDR_BEATS] <= m_axi_rdata[8*i+:8];
        else hdr_exp[i] <= m_axi_rdata[8*i+:8];
      end
    end
    for (i = 0; i < 16; i = i + 1)
    emax_s1[i] <= smax4(
        {
          (4 * i + 3 < ld_m) ? hdr_exp[4*i+3] : EXP_FLOOR,
          (4 * i + 2 < ld_m) ? hdr_exp[4*i+2] : EXP_FLOOR,
          (4 * i + 1 < ld_m) ? hdr_exp[4*i+1] : EXP_FLOOR,
          (4 * i < ld_m) ? hdr_exp[4*i] : EXP_FLOOR
        }
    );
    for (i = 0; i < 4; i = i + 1)
    emax_s2[i] <= smax4({emax_s1[4*i+3], emax_s1[4*i+2], emax_s1[4*i+1], emax_s1[4*i]});
    jdma_load_emax <= smax4({emax_s2[3], emax_s2[2], emax_s2[1], emax_s2[0]});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) emax_valid <= {(EMAX_STAGES + 1) {1'b0}};
    else if (ld_state == ST_SETUP) emax_valid <= {(EMAX_STAGES + 1) {1'b0}};
    else emax_valid <= emax_valid | {emax_valid[EMAX_STAGES-1:0], hdr_last};
  end
  wire emax_ready = emax_valid[EMAX_STAGES];

  // pad column of an odd M, written while the header is read
  reg [1:0] pad_left;
  reg pad_slice;
  wire pad_write = (pad_left != 2'd0);

  // beat buffer ahead of the row walk
  reg buf_valid;
  reg [UST_JEV_AXI_DW-1:0] buf_data;
  wire walk_step;
  wire walk_beat_end;
  wire buf_take = walk_step && walk_beat_end;
  wire elem_beat = ld_run && !ld_desc && !hdr_beat;

  assign m_axi_rready = ld_run && (ld_desc || hdr_beat || !buf_valid || buf_take);

  always @(posedge clk) begin
    if (elem_beat && ld_r_fire) buf_data <= m_axi_rdata;
    if (ld_desc && ld_r_fire) begin
      if (ld_beat_count[0]) jdma_desc_data[UST_JEV_DESC_W-1:UST_JEV_AXI_DW] <= m_axi_rdata;
      else jdma_desc_data[UST_JEV_AXI_DW-1:0] <= m_axi_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_valid <= 1'b0;
    else if (ld_state == ST_SETUP) buf_valid <= 1'b0;
    else if (elem_beat && ld_r_fire) buf_valid <= 1'b1;
    else if (buf_take) buf_valid <= 1'b0;
  end

  // row walk: a segment ends at the end of a beat, of a row or of a slice
  reg [UST_JEV_DIM_W-1:0] walk_row;
  reg [UST_JEV_DIM_W-1:0] walk_col;
  reg [POS_W-1:0] walk_pos;
  reg walk_busy;

  wire [SEG_W-1:0] room_beat = BEAT_ELEMS[SEG_W-1:0] - {1'b0, walk_pos};
  wire [UST_JEV_DIM_W-1:0] room_row = ld_m - walk_col;
  wire [SLICE_POS_W:0] room_slice = 6'd32 - {1'b0, walk_col[SLICE_POS_W-1:0]};
  wire [SEG_W-1:0] len_beat_row = (room_row < {3'd0, room_beat}) ? room_row[SEG_W-1:0] : room_beat;
  wire [SEG_W-1:0] walk_len = (room_slice < {2'd0, len_beat_row}) ? room_slice[SEG_W-1:0] :
      len_beat_row;
  wire walk_row_end = (room_row == {3'd0, walk_len});
  wire walk_slice_end = walk_row_end || (room_slice == {2'd0, walk_len});
  wire walk_last = walk_row_end && (walk_row == ld_m - 1'b1);
  assign walk_beat_end = ({1'b0, walk_pos} + walk_len == BEAT_ELEMS[SEG_W-1:0]) || walk_last;
  assign walk_step = walk_busy && buf_valid && emax_ready && !pad_write;

  // the row's exponent relative to e_max, clamped where every part underflows anyway
  wire [UST_BF_EXP_W-1:0] walk_exp = hdr_exp[walk_row[UST_JEV_COL_W-1:0]];
  wire signed [UST_BF_EXP_W:0] walk_rel = $signed(
      {walk_exp[UST_BF_EXP_W-1], walk_exp}
  ) - $signed(
      {jdma_load_emax[UST_BF_EXP_W-1], jdma_load_emax}
  );
  wire walk_floor = (walk_rel < -9'sd128);
  wire [UST_JEV_DIM_W-1:0] walk_diag_off = walk_row - walk_col;
  wire walk_diag = (walk_row >= walk_col) && (walk_diag_off < {3'd0, walk_len});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row  <= {UST_JEV_DIM_W{1'b0}};
      walk_col  <= {UST_JEV_DIM_W{1'b0}};
      walk_pos  <= {POS_W{1'b0}};
      walk_busy <= 1'b0;
    end else if (ld_state == ST_SETUP) begin
      walk_row  <= {UST_JEV_DIM_W{1'b0}};
      walk_col  <= {UST_JEV_DIM_W{1'b0}};
      walk_pos  <= {POS_W{1'b0}};
      walk_busy <= !ld_desc;
    end else if (walk_step) begin
      walk_row <= walk_row_end ? walk_row + 1'b1 : walk_row;
      walk_col <= walk_row_end ? {UST_JEV_DIM_W{1'b0}} : walk_col + {3'd0, walk_len};
      walk_pos <= walk_pos + walk_len[POS_W-1:0];
      if (walk_last) walk_busy <= 1'b0;
    end
  end

  // stage 1: the segment's row, its beat held in the converters
  reg seg_valid_s1;
  reg [UST_BF_EXP_W-1:0] seg_exp_s1;
  reg [UST_JEV_COL_W-1:0] seg_col_s1;
  reg seg_slice_s1;
  reg [SLICE_POS_W-1:0] seg_first_s1;
  reg [POS_W-1:0] seg_pos_s1;
  reg [SEG_W-1:0] seg_len_s1;
  reg seg_end_s1;
  reg seg_diag_s1;
  reg [POS_W-1:0] seg_diag_pos_s1;

  always @(posedge clk) begin
    seg_exp_s1 <= walk_floor ? EXP_FLOOR : walk_rel[UST_BF_EXP_W-1:0];
    seg_col_s1 <= walk_row[UST_JEV_COL_W-1:0];
    seg_slice_s1 <= walk_col[SLICE_POS_W];
    seg_first_s1 <= walk_col[SLICE_POS_W-1:0];
    seg_pos_s1 <= walk_pos;
    seg_len_s1 <= walk_len;
    seg_end_s1 <= walk_slice_end;
    seg_diag_s1 <= walk_diag;
    seg_diag_pos_s1 <= walk_pos + walk_diag_off[POS_W-1:0];
  end

  // stages 1 and 2: block-floating to wide, conjugated, diagonal made real
  wire [UST_CWIDE_W*BEAT_ELEMS-1:0] conv_elem;
  wire [BEAT_ELEMS-1:0] conv_neg_diag;
  generate
    for (g = 0; g < BEAT_ELEMS; g = g + 1) begin : g_conv
      wire re_sign;
      /* verilator lint_off UNUSEDSIGNAL */
      wire im_sign;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [UST_FP24_W-1:0] re24;
      wire [UST_FP24_W-1:0] im24;
      wire [UST_WIDE_W-1:0] re_wide;
      wire [UST_WIDE_W-1:0] im_wide;
      wire is_diag = seg_diag_s1 && (seg_diag_pos_s1 == g);
      ust_jdma_from_bf u_re (
          .clk (clk),
          .mant(buf_data[g*UST_BF_ELEM_W+:UST_BF_MANT_W]),
          .exp (seg_exp_s1),
          .sign(re_sign),
          .y   (re24)
      );
      ust_jdma_from_bf u_im (
          .clk (clk),
          .mant(buf_data[g*UST_BF_ELEM_W+UST_BF_MANT_W+:UST_BF_MANT_W]),
          .exp (seg_exp_s1),
          .sign(im_sign),
          .y   (im24)
      );
      ust_fp_widen u_re_wide (
          .a(re24),
          .y(re_wide)
      );
      ust_fp_widen u_im_wide (
          .a(im24),
          .y(im_wide)
      );
      // a zero part stays +0 under the conjugate
      wire im_zero = (im_wide[UST_WIDE_W-2:0] == {(UST_WIDE_W - 1) {1'b0}});
      assign conv_elem[g*UST_CWIDE_W+:UST_CWIDE_W] = {
        (is_diag || im_zero) ? UST_WIDE_ZERO : {~im_wide[UST_WIDE_W-1], im_wide[UST_WIDE_W-2:0]},
        re_wide
      };
      assign conv_neg_diag[g] = is_diag && re_sign;
    end
  endgenerate

  reg seg_valid_s2;
  reg [UST_CWIDE_W*BEAT_ELEMS-1:0] seg_elem_s2;
  reg [UST_JEV_COL_W-1:0] seg_col_s2;
  reg seg_slice_s2;
  reg [SLICE_POS_W-1:0] seg_first_s2;
  reg [POS_W-1:0] seg_pos_s2;
  reg [SEG_W-1:0] seg_len_s2;
  reg seg_end_s2;

  always @(posedge clk) begin
    seg_elem_s2  <= conv_elem;
    seg_col_s2   <= seg_col_s1;
    seg_slice_s2 <= seg_slice_s1;
    seg_first_s2 <= seg_first_s1;
    seg_pos_s2   <= seg_pos_s1;
    seg_len_s2   <= seg_len_s1;
    seg_end_s2   <= seg_end_s1;
  end

  // stage 3: the segment placed into the slice, written when the slice is complete
  reg [UST_JEV_SLICE_W-1:0] slice_acc;
  reg [UST_JEV_SLICE_W-1:0] slice_merged;
  reg [UST_JEV_DIM_W-1:0] slice_limit;
  reg [POS_W-1:0] place_src;
  reg [SLICE_POS_W:0] place_end;

  always @(*) begin
    place_end   = {1'b0, seg_first_s2} + {2'd0, seg_len_s2};
    slice_limit = seg_slice_s2 ? ld_m - 7'd32 : ld_m;
    place_src   = {POS_W{1'b0}};
    for (i = 0; i < UST_JEV_SLICE; i = i + 1) begin
      place_src = i[POS_W-1:0] - seg_first_s2[POS_W-1:0] + seg_pos_s2;
      if (i >= seg_first_s2 && i < place_end)
        slice_merged[i*UST_CWIDE_W+:UST_CWIDE_W] = seg_elem_s2[place_src*UST_CWIDE_W+:UST_CWIDE_W];
      else slice_merged[i*UST_CWIDE_W+:UST_CWIDE_W] = slice_acc[i*UST_CWIDE_W+:UST_CWIDE_W];
    end
  end


  always @(posedge clk) begin
    if (seg_valid_s2) slice_acc <= slice_merged;
    if (pad_write) begin
      jdma_mem_addr <= {ld_m[UST_JEV_COL_W-1:0], pad_slice};
      jdma_mem_data <= {UST_JEV_SLICE_W{1'b0}};
    end else begin
      jdma_mem_addr <= {seg_col_s2, seg_slice_s2};
      for (i = 0; i < UST_JEV_SLICE; i = i + 1)
      jdma_mem_data[i*UST_CWIDE_W+:UST_CWIDE_W] <= (i < slice_limit) ?
            slice_merged[i*UST_CWIDE_W+:UST_CWIDE_W] : {UST_CWIDE_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_s1 <= 1'b0;
      seg_valid_s2 <= 1'b0;
      jdma_mem_we <= 1'b0;
      pad_left <= 2'd0;
      pad_slice <= 1'b0;
      jdma_load_not_psd <= 1'b0;
    end else begin
      seg_valid_s1 <= walk_step;
      seg_valid_s2 <= seg_valid_s1;
      jdma_mem_we  <= pad_write || (seg_valid_s2 && seg_end_s2);
      if (ld_state == ST_SETUP) begin
        pad_left <= (ld_desc || !ld_m[0]) ? 2'd0 : (ld_m > 7'd32) ? 2'd2 : 2'd1;
        pad_slice <= 1'b0;
        jdma_load_not_psd <= 1'b0;
      end else if (pad_write) begin
        pad_left  <= pad_left - 1'b1;
        pad_slice <= 1'b1;
      end
      if (seg_valid_s1 && (|conv_neg_diag)) jdma_load_not_psd <= 1'b1;
    end
  end

  // command control
  wire ld_finish = ld_run && ld_rgen_idle && (ld_beat_count == ld_total_beats) && !walk_busy &&
      !seg_valid_s1 && !seg_valid_s2 && !pad_write;

  always @(posedge clk) begin
    if (ld_state == ST_IDLE && load_start) begin
      ld_addr <= {load_addr[ADDR_W-1:6], 6'd0};
      ld_m <= jctl_job_m;
    end
    if (ld_state == ST_SIZE) ld_elems <= ld_m * ld_m;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state <= ST_IDLE;
      ld_desc <= 1'b0;
      ld_beat_count <= {BEATS_W{1'b0}};
      ld_err_acc <= 1'b0;
      load_done <= 1'b0;
      load_err <= 1'b0;
    end else begin
      load_done <= 1'b0;
      case (ld_state)
        ST_IDLE: begin
          if (load_start) begin
            ld_state <= ST_SIZE;
            ld_desc <= load_desc;
            ld_err_acc <= 1'b0;
            ld_beat_count <= {BEATS_W{1'b0}};
          end
        end
        ST_SIZE:  ld_state <= ST_SETUP;
        ST_SETUP: ld_state <= ST_RUN;
        ST_RUN: begin
          if (ld_finish) begin
            ld_state  <= ST_IDLE;
            load_done <= 1'b1;
            load_err  <= ld_err_acc;
          end
        end
        default:  ld_state <= ST_IDLE;
      endcase
      if (ld_r_fire) begin
        ld_beat_count <= ld_beat_count + 1'b1;
        if (m_axi_rresp[1]) ld_err_acc <= 1'b1;
      end
    end
  end

endmodule
