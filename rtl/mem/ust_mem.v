module ust_mem (
    clk,
    rst_n,
    ctl_phase,
    ctl_mem_vexp_clear,
    ctl_mem_vexp_buf,
    mem_vexp,
    dma_mem_req,
    dma_mem_we,
    dma_mem_region,
    dma_mem_buf,
    dma_mem_col,
    dma_mem_major,
    dma_mem_minor,
    dma_mem_mask,
    dma_mem_wdata,
    dma_memr_req,
    dma_memr_region,
    dma_memr_buf,
    dma_memr_col,
    dma_memr_major,
    dma_memr_minor,
    mem_dma_memr_rdata,
    mac_mema_req,
    mac_mema_region,
    mac_mema_buf,
    mac_mema_col,
    mac_mema_major,
    mac_mema_minor,
    mem_mac_mema_rdata,
    mac_mems_req,
    mac_mems_region,
    mac_mems_buf,
    mac_mems_col,
    mac_mems_major,
    mac_mems_minor,
    mem_mac_mems_rdata,
    mac_memw_req,
    mac_memw_we,
    mac_memw_region,
    mac_memw_buf,
    mac_memw_col,
    mac_memw_major,
    mac_memw_minor,
    mac_memw_mask,
    mac_memw_wdata,
    user_mem_req,
    user_mem_region,
    user_mem_buf,
    user_mem_col,
    user_mem_major,
    user_mem_minor,
    mem_user_mem_rdata,
    chol_mem_req,
    chol_mem_region,
    chol_mem_buf,
    chol_mem_col,
    chol_mem_major,
    chol_mem_minor,
    mem_chol_mem_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = $clog2(UST_LANES);
  localparam CRD_W = UST_IDX_W + 1;
  localparam BUS_W = UST_LANES * UST_CWIDE_W;
  localparam FP_BUS_W = UST_LANES * UST_CFP24_W;
  localparam CRD_BUS_W = UST_LANES * CRD_W;
  localparam EXP_BUS_W = UST_LANES * UST_EXP_W;
  localparam VEXP_W = UST_L_MAX * UST_EXP_W;
  localparam VEXP_CUT = UST_LANES / 4;
  localparam VEXP_TREE_W = VEXP_CUT * UST_EXP_W;
  localparam NARROW_DROP_W = UST_WIDE_FRAC_W - UST_FP24_FRAC_W;
  localparam NARROW_IN_W = UST_EXP_W + UST_FP24_FRAC_W + 1;
  localparam KIND_1P = 0;
  localparam KIND_1R1W = 1;
  localparam KIND_2R1W = 2;

  input clk;
  input rst_n;
  // ownership is checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  input [3:0] ctl_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  input ctl_mem_vexp_clear;
  input ctl_mem_vexp_buf;
  output [2*VEXP_W-1:0] mem_vexp;

  input dma_mem_req;
  input dma_mem_we;
  input [2:0] dma_mem_region;
  input dma_mem_buf;
  input dma_mem_col;
  input [UST_IDX_W-1:0] dma_mem_major;
  input [UST_IDX_W-1:0] dma_mem_minor;
  input [UST_LANES-1:0] dma_mem_mask;
  input [BUS_W-1:0] dma_mem_wdata;

  input dma_memr_req;
  input [2:0] dma_memr_region;
  input dma_memr_buf;
  input dma_memr_col;
  input [UST_IDX_W-1:0] dma_memr_major;
  input [UST_IDX_W-1:0] dma_memr_minor;
  output reg [BUS_W-1:0] mem_dma_memr_rdata;

  input mac_mema_req;
  input [2:0] mac_mema_region;
  input mac_mema_buf;
  input mac_mema_col;
  input [UST_IDX_W-1:0] mac_mema_major;
  input [UST_IDX_W-1:0] mac_mema_minor;
  output reg [BUS_W-1:0] mem_mac_mema_rdata;

  input mac_mems_req;
  input [2:0] mac_mems_region;
  input mac_mems_buf;
  input mac_mems_col;
  input [UST_IDX_W-1:0] mac_mems_major;
  input [UST_IDX_W-1:0] mac_mems_minor;
  output reg [BUS_W-1:0] mem_mac_mems_rdata;

  input mac_memw_req;
  input mac_memw_we;
  input [2:0] mac_memw_region;
  input mac_memw_buf;
  input mac_memw_col;
  input [UST_IDX_W-1:0] mac_memw_major;
  input [UST_IDX_W-1:0] mac_memw_minor;
  input [UST_LANES-1:0] mac_memw_mask;
  input [BUS_W-1:0] mac_memw_wdata;

  input user_mem_req;
  input [2:0] user_mem_region;
  // only HVS is read here, which has no buffers
  /* verilator lint_off UNUSEDSIGNAL */
  input user_mem_buf;
  /* verilator lint_on UNUSEDSIGNAL */
  input user_mem_col;
  input [UST_IDX_W-1:0] user_mem_major;
  input [UST_IDX_W-1:0] user_mem_minor;
  output reg [BUS_W-1:0] mem_user_mem_rdata;

  input chol_mem_req;
  input [2:0] chol_mem_region;
  // only GRAM is read here, which has no buffers
  /* verilator lint_off UNUSEDSIGNAL */
  input chol_mem_buf;
  /* verilator lint_on UNUSEDSIGNAL */
  input chol_mem_col;
  input [UST_IDX_W-1:0] chol_mem_major;
  input [UST_IDX_W-1:0] chol_mem_minor;
  output reg [BUS_W-1:0] mem_chol_mem_rdata;

  genvar lane;
  genvar buffer;
  genvar column;

  // Exponent of a wide value narrowed to fp24, from its exponent, kept fraction and guard bit.
  // The rounded fraction carries into the exponent only when all of these fraction bits are set.
  function [UST_EXP_W-1:0] narrow_exp;
    input [UST_EXP_W+UST_FP24_FRAC_W:0] value;
    reg [UST_EXP_W-1:0] exp;
    begin
      exp = value[UST_EXP_W+UST_FP24_FRAC_W:UST_FP24_FRAC_W+1];
      if (exp == {UST_EXP_W{1'b0}} || exp == UST_EXP_SAT[UST_EXP_W-1:0]) begin
        narrow_exp = exp;
      end else begin
        narrow_exp = exp + {{(UST_EXP_W - 1) {1'b0}}, &value[UST_FP24_FRAC_W:0]};
      end
    end
  endfunction

  // slice addressing, one unit per port
  wire [LANE_W-1:0] mem_dma_rot;
  wire [CRD_BUS_W-1:0] mem_dma_row;
  wire [CRD_BUS_W-1:0] mem_dma_col;
  wire [UST_LANES-1:0] mem_dma_ok;
  wire [LANE_W-1:0] mem_dmar_rot;
  wire [CRD_BUS_W-1:0] mem_dmar_row;
  wire [CRD_BUS_W-1:0] mem_dmar_col;
  wire [UST_LANES-1:0] mem_dmar_ok;
  wire [LANE_W-1:0] mem_mema_rot;
  wire [CRD_BUS_W-1:0] mem_mema_row;
  wire [CRD_BUS_W-1:0] mem_mema_col;
  wire [UST_LANES-1:0] mem_mema_ok;
  wire [LANE_W-1:0] mem_mems_rot;
  wire [CRD_BUS_W-1:0] mem_mems_row;
  wire [CRD_BUS_W-1:0] mem_mems_col;
  wire [UST_LANES-1:0] mem_mems_ok;
  wire [LANE_W-1:0] mem_memw_rot;
  wire [CRD_BUS_W-1:0] mem_memw_row;
  wire [CRD_BUS_W-1:0] mem_memw_col;
  wire [UST_LANES-1:0] mem_memw_ok;
  wire [LANE_W-1:0] mem_user_rot;
  wire [CRD_BUS_W-1:0] mem_user_row;
  wire [CRD_BUS_W-1:0] mem_user_col;
  wire [UST_LANES-1:0] mem_user_ok;
  wire [LANE_W-1:0] mem_chol_rot;
  wire [CRD_BUS_W-1:0] mem_chol_row;
  wire [CRD_BUS_W-1:0] mem_chol_col;
  wire [UST_LANES-1:0] mem_chol_ok;

  ust_mem_addr u_dma_addr (
      .region(dma_mem_region),
      .col(dma_mem_col),
      .major(dma_mem_major),
      .minor(dma_mem_minor),
      .rot(mem_dma_rot),
      .bank_row(mem_dma_row),
      .bank_col(mem_dma_col),
      .bank_ok(mem_dma_ok)
  );

  ust_mem_addr u_dmar_addr (
      .region(dma_memr_region),
      .col(dma_memr_col),
      .major(dma_memr_major),
      .minor(dma_memr_minor),
      .rot(mem_dmar_rot),
      .bank_row(mem_dmar_row),
      .bank_col(mem_dmar_col),
      .bank_ok(mem_dmar_ok)
  );

  ust_mem_addr u_mema_addr (
      .region(mac_mema_region),
      .col(mac_mema_col),
      .major(mac_mema_major),
      .minor(mac_mema_minor),
      .rot(mem_mema_rot),
      .bank_row(mem_mema_row),
      .bank_col(mem_mema_col),
      .bank_ok(mem_mema_ok)
  );

  ust_mem_addr u_mems_addr (
      .region(mac_mems_region),
      .col(mac_mems_col),
      .major(mac_mems_major),
      .minor(mac_mems_minor),
      .rot(mem_mems_rot),
      .bank_row(mem_mems_row),
      .bank_col(mem_mems_col),
      .bank_ok(mem_mems_ok)
  );

  ust_mem_addr u_memw_addr (
      .region(mac_memw_region),
      .col(mac_memw_col),
      .major(mac_memw_major),
      .minor(mac_memw_minor),
      .rot(mem_memw_rot),
      .bank_row(mem_memw_row),
      .bank_col(mem_memw_col),
      .bank_ok(mem_memw_ok)
  );

  ust_mem_addr u_user_addr (
      .region(user_mem_region),
      .col(user_mem_col),
      .major(user_mem_major),
      .minor(user_mem_minor),
      .rot(mem_user_rot),
      .bank_row(mem_user_row),
      .bank_col(mem_user_col),
      .bank_ok(mem_user_ok)
  );

  ust_mem_addr u_chol_addr (
      .region(chol_mem_region),
      .col(chol_mem_col),
      .major(chol_mem_major),
      .minor(chol_mem_minor),
      .rot(mem_chol_rot),
      .bank_row(mem_chol_row),
      .bank_col(mem_chol_col),
      .bank_ok(mem_chol_ok)
  );

  // request decode
  wire mem_dma_wr = dma_mem_req && dma_mem_we;
  wire mem_memw_wr = mac_memw_req && mac_memw_we;
  wire [1:0] mem_dma_wr_h;
  wire [1:0] mem_dma_wr_v;
  wire [1:0] mem_dma_rd_v;
  wire [1:0] mem_mema_rd_h;
  wire [1:0] mem_mema_rd_v;
  wire [1:0] mem_mems_rd_h;
  wire [1:0] mem_memw_wr_v;
  wire mem_mema_rd_g = mac_mema_req && (mac_mema_region == UST_RGN_G);
  wire mem_mems_rd_g = mac_mems_req && (mac_mems_region == UST_RGN_G);
  wire mem_memw_wr_g = mem_memw_wr && (mac_memw_region == UST_RGN_G);
  wire mem_memw_wr_gram = mem_memw_wr && (mac_memw_region == UST_RGN_GRAM);
  wire mem_memw_wr_hvs = mem_memw_wr && (mac_memw_region == UST_RGN_HVS);
  wire mem_user_rd_hvs = user_mem_req && (user_mem_region == UST_RGN_HVS);
  wire mem_chol_rd_gram = chol_mem_req && (chol_mem_region == UST_RGN_GRAM);

  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_decode
      assign mem_dma_wr_h[buffer] = mem_dma_wr && (dma_mem_region == UST_RGN_H) &&
          (dma_mem_buf == buffer);
      assign mem_dma_wr_v[buffer] = mem_dma_wr && (dma_mem_region == UST_RGN_V) &&
          (dma_mem_buf == buffer);
      assign mem_dma_rd_v[buffer] = dma_memr_req && (dma_memr_region == UST_RGN_V) &&
          (dma_memr_buf == buffer);
      assign mem_mema_rd_h[buffer] = mac_mema_req && (mac_mema_region == UST_RGN_H) &&
          (mac_mema_buf == buffer);
      assign mem_mema_rd_v[buffer] = mac_mema_req && (mac_mema_region == UST_RGN_V) &&
          (mac_mema_buf == buffer);
      assign mem_mems_rd_h[buffer] = mac_mems_req && (mac_mems_region == UST_RGN_H) &&
          (mac_mems_buf == buffer);
      assign mem_memw_wr_v[buffer] = mem_memw_wr && (mac_memw_region == UST_RGN_V) &&
          (mac_memw_buf == buffer);
    end
  endgenerate

  // write data, narrowed and turned from lanes to banks
  wire [FP_BUS_W-1:0] mem_dma_narrow;
  wire [FP_BUS_W-1:0] mem_dma_bank_data;
  wire [UST_LANES-1:0] mem_dma_bank_mask;
  wire [BUS_W-1:0] mem_memw_bank_wide;
  wire [UST_LANES-1:0] mem_memw_bank_mask;

  // each lane's mask bit rides with its data
  wire [UST_LANES*(UST_CFP24_W+1)-1:0] mem_dma_lane_pack;
  wire [UST_LANES*(UST_CFP24_W+1)-1:0] mem_dma_bank_pack;
  wire [UST_LANES*(UST_CWIDE_W+1)-1:0] mem_memw_lane_pack;
  wire [UST_LANES*(UST_CWIDE_W+1)-1:0] mem_memw_bank_pack;

  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_narrow
      ust_fp_narrow u_dma_re (
          .a(dma_mem_wdata[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .y(mem_dma_narrow[lane*UST_CFP24_W+:UST_FP24_W])
      );

      ust_fp_narrow u_dma_im (
          .a(dma_mem_wdata[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .y(mem_dma_narrow[lane*UST_CFP24_W+UST_FP24_W+:UST_FP24_W])
      );
    end
  endgenerate

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CFP24_W + 1),
      .BACK (1)
  ) u_dma_wr_rot (
      .amount  (mem_dma_rot),
      .data_in (mem_dma_lane_pack),
      .data_out(mem_dma_bank_pack)
  );

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CWIDE_W + 1),
      .BACK (1)
  ) u_memw_wr_rot (
      .amount  (mem_memw_rot),
      .data_in (mem_memw_lane_pack),
      .data_out(mem_memw_bank_pack)
  );

  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_pack
      assign mem_dma_lane_pack[lane*(UST_CFP24_W+1)+:UST_CFP24_W+1] = {
        dma_mem_mask[lane], mem_dma_narrow[lane*UST_CFP24_W+:UST_CFP24_W]
      };
      assign mem_dma_bank_data[lane*UST_CFP24_W+:UST_CFP24_W] =
          mem_dma_bank_pack[lane*(UST_CFP24_W+1)+:UST_CFP24_W];
      assign mem_dma_bank_mask[lane] = mem_dma_bank_pack[lane*(UST_CFP24_W+1)+UST_CFP24_W];
      assign mem_memw_lane_pack[lane*(UST_CWIDE_W+1)+:UST_CWIDE_W+1] = {
        mac_memw_mask[lane], mac_memw_wdata[lane*UST_CWIDE_W+:UST_CWIDE_W]
      };
      assign mem_memw_bank_wide[lane*UST_CWIDE_W+:UST_CWIDE_W] =
          mem_memw_bank_pack[lane*(UST_CWIDE_W+1)+:UST_CWIDE_W];
      assign mem_memw_bank_mask[lane] = mem_memw_bank_pack[lane*(UST_CWIDE_W+1)+UST_CWIDE_W];
    end
  endgenerate

  wire [UST_LANES-1:0] mem_dma_bank_wr = mem_dma_ok & mem_dma_bank_mask;
  wire [UST_LANES-1:0] mem_memw_bank_wr = mem_memw_ok & mem_memw_bank_mask;

  // Writes to the flop regions land a cycle late. Their banks register the read address and
  // select the word after it, so a read still returns the word from before a write of its cycle.
  reg [1:0] mem_dma_wr_v_s1;
  reg [UST_LANES-1:0] mem_dma_bank_wr_s1;
  reg [CRD_BUS_W-1:0] mem_dma_row_s1;
  reg [CRD_BUS_W-1:0] mem_dma_col_s1;
  reg [FP_BUS_W-1:0] mem_dma_bank_data_s1;
  reg [1:0] mem_memw_wr_v_s1;
  reg mem_memw_wr_g_s1;
  reg mem_memw_wr_gram_s1;
  reg mem_memw_wr_hvs_s1;
  reg [UST_LANES-1:0] mem_memw_bank_wr_s1;
  reg [CRD_BUS_W-1:0] mem_memw_row_s1;
  reg [CRD_BUS_W-1:0] mem_memw_col_s1;
  reg [BUS_W-1:0] mem_memw_bank_wide_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_dma_wr_v_s1 <= 2'b00;
      mem_memw_wr_v_s1 <= 2'b00;
      mem_memw_wr_g_s1 <= 1'b0;
      mem_memw_wr_gram_s1 <= 1'b0;
      mem_memw_wr_hvs_s1 <= 1'b0;
    end else begin
      mem_dma_wr_v_s1 <= mem_dma_wr_v;
      mem_memw_wr_v_s1 <= mem_memw_wr_v;
      mem_memw_wr_g_s1 <= mem_memw_wr_g;
      mem_memw_wr_gram_s1 <= mem_memw_wr_gram;
      mem_memw_wr_hvs_s1 <= mem_memw_wr_hvs;
    end
  end

  always @(posedge clk) begin
    if (|mem_dma_wr_v) begin
      mem_dma_bank_wr_s1 <= mem_dma_bank_wr;
      mem_dma_row_s1 <= mem_dma_row;
      mem_dma_col_s1 <= mem_dma_col;
      mem_dma_bank_data_s1 <= mem_dma_bank_data;
    end
    if (mem_memw_wr) begin
      mem_memw_bank_wr_s1 <= mem_memw_bank_wr;
      mem_memw_row_s1 <= mem_memw_row;
      mem_memw_col_s1 <= mem_memw_col;
      mem_memw_bank_wide_s1 <= mem_memw_bank_wide;
    end
  end

  // narrowing commutes with the rotation, so the write port keeps one rotator
  wire [FP_BUS_W-1:0] mem_memw_bank_data_s1;

  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_narrow_s1
      ust_fp_narrow u_memw_re (
          .a(mem_memw_bank_wide_s1[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .y(mem_memw_bank_data_s1[lane*UST_CFP24_W+:UST_FP24_W])
      );

      ust_fp_narrow u_memw_im (
          .a(mem_memw_bank_wide_s1[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .y(mem_memw_bank_data_s1[lane*UST_CFP24_W+UST_FP24_W+:UST_FP24_W])
      );
    end
  endgenerate

  // H, two buffers in one-port macros, written by the DMA only
  wire [FP_BUS_W-1:0] mem_h_rdata[0:1];

  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_h
      wire [UST_LANES-1:0] h_wr_en = mem_dma_wr_h[buffer] ? mem_dma_bank_wr : {UST_LANES{1'b0}};
      wire h_mema = mem_mema_rd_h[buffer];
      wire [UST_LANES-1:0] h_rd_en = h_mema ? mem_mema_ok :
          mem_mems_rd_h[buffer] ? mem_mems_ok : {UST_LANES{1'b0}};
      wire [CRD_BUS_W-1:0] h_rd_row = h_mema ? mem_mema_row : mem_mems_row;
      wire [CRD_BUS_W-1:0] h_rd_col = h_mema ? mem_mema_col : mem_mems_col;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FP_BUS_W-1:0] h_rd1_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      ust_mem_region #(
          .ROWS (UST_N_MAX),
          .COLS (UST_M_MAX),
          .WIDTH(UST_CFP24_W),
          .KIND (KIND_1P)
      ) u_h (
          .clk(clk),
          .wr_en(h_wr_en),
          .wr_row(mem_dma_row),
          .wr_col(mem_dma_col),
          .wr_data(mem_dma_bank_data),
          .rd0_en(h_rd_en),
          .rd0_row(h_rd_row),
          .rd0_col(h_rd_col),
          .rd0_data(mem_h_rdata[buffer]),
          .rd1_en({UST_LANES{1'b0}}),
          .rd1_row({CRD_BUS_W{1'b0}}),
          .rd1_col({CRD_BUS_W{1'b0}}),
          .rd1_data(h_rd1_unused)
      );
    end
  endgenerate

  // V, two buffers in flops
  wire [ FP_BUS_W-1:0] mem_v_rdata     [0:1];
  wire [UST_LANES-1:0] mem_v_wr_en     [0:1];
  wire [UST_LANES-1:0] mem_v_wr_en_s1  [0:1];
  wire [ FP_BUS_W-1:0] mem_v_wr_data_s1[0:1];

  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_v
      wire v_dma_wr = mem_dma_wr_v[buffer];
      wire v_dma_wr_s1 = mem_dma_wr_v_s1[buffer];
      wire [CRD_BUS_W-1:0] v_wr_row_s1 = v_dma_wr_s1 ? mem_dma_row_s1 : mem_memw_row_s1;
      wire [CRD_BUS_W-1:0] v_wr_col_s1 = v_dma_wr_s1 ? mem_dma_col_s1 : mem_memw_col_s1;
      wire v_mema = mem_mema_rd_v[buffer];
      wire [UST_LANES-1:0] v_rd_en = v_mema ? mem_mema_ok :
          mem_dma_rd_v[buffer] ? mem_dmar_ok : {UST_LANES{1'b0}};
      wire [CRD_BUS_W-1:0] v_rd_row = v_mema ? mem_mema_row : mem_dmar_row;
      wire [CRD_BUS_W-1:0] v_rd_col = v_mema ? mem_mema_col : mem_dmar_col;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FP_BUS_W-1:0] v_rd1_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mem_v_wr_en[buffer] = v_dma_wr ? mem_dma_bank_wr :
          mem_memw_wr_v[buffer] ? mem_memw_bank_wr : {UST_LANES{1'b0}};
      assign mem_v_wr_en_s1[buffer] = v_dma_wr_s1 ? mem_dma_bank_wr_s1 :
          mem_memw_wr_v_s1[buffer] ? mem_memw_bank_wr_s1 : {UST_LANES{1'b0}};
      assign mem_v_wr_data_s1[buffer] = v_dma_wr_s1 ? mem_dma_bank_data_s1 : mem_memw_bank_data_s1;

      ust_mem_region #(
          .ROWS (UST_M_MAX),
          .COLS (UST_L_MAX),
          .WIDTH(UST_CFP24_W),
          .KIND (KIND_1R1W)
      ) u_v (
          .clk(clk),
          .wr_en(mem_v_wr_en_s1[buffer]),
          .wr_row(v_wr_row_s1),
          .wr_col(v_wr_col_s1),
          .wr_data(mem_v_wr_data_s1[buffer]),
          .rd0_en(v_rd_en),
          .rd0_row(v_rd_row),
          .rd0_col(v_rd_col),
          .rd0_data(mem_v_rdata[buffer]),
          .rd1_en({UST_LANES{1'b0}}),
          .rd1_row({CRD_BUS_W{1'b0}}),
          .rd1_col({CRD_BUS_W{1'b0}}),
          .rd1_data(v_rd1_unused)
      );
    end
  endgenerate

  // G in flops, read by both array ports at once for the Gram op
  wire [FP_BUS_W-1:0] mem_g_rdata0;
  wire [FP_BUS_W-1:0] mem_g_rdata1;

  ust_mem_region #(
      .ROWS (UST_L_MAX),
      .COLS (UST_M_MAX),
      .WIDTH(UST_CFP24_W),
      .KIND (KIND_2R1W)
  ) u_g (
      .clk(clk),
      .wr_en(mem_memw_wr_g_s1 ? mem_memw_bank_wr_s1 : {UST_LANES{1'b0}}),
      .wr_row(mem_memw_row_s1),
      .wr_col(mem_memw_col_s1),
      .wr_data(mem_memw_bank_data_s1),
      .rd0_en(mem_mema_rd_g ? mem_mema_ok : {UST_LANES{1'b0}}),
      .rd0_row(mem_mema_row),
      .rd0_col(mem_mema_col),
      .rd0_data(mem_g_rdata0),
      .rd1_en(mem_mems_rd_g ? mem_mems_ok : {UST_LANES{1'b0}}),
      .rd1_row(mem_mems_row),
      .rd1_col(mem_mems_col),
      .rd1_data(mem_g_rdata1)
  );

  // GRAM and HVS in flops, wide
  wire [BUS_W-1:0] mem_gram_rdata;
  wire [BUS_W-1:0] mem_hvs_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUS_W-1:0] mem_gram_rd1_unused;
  wire [BUS_W-1:0] mem_hvs_rd1_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  ust_mem_region #(
      .ROWS (UST_L_MAX),
      .COLS (UST_L_MAX),
      .WIDTH(UST_CWIDE_W),
      .KIND (KIND_1R1W)
  ) u_gram (
      .clk(clk),
      .wr_en(mem_memw_wr_gram_s1 ? mem_memw_bank_wr_s1 : {UST_LANES{1'b0}}),
      .wr_row(mem_memw_row_s1),
      .wr_col(mem_memw_col_s1),
      .wr_data(mem_memw_bank_wide_s1),
      .rd0_en(mem_chol_rd_gram ? mem_chol_ok : {UST_LANES{1'b0}}),
      .rd0_row(mem_chol_row),
      .rd0_col(mem_chol_col),
      .rd0_data(mem_gram_rdata),
      .rd1_en({UST_LANES{1'b0}}),
      .rd1_row({CRD_BUS_W{1'b0}}),
      .rd1_col({CRD_BUS_W{1'b0}}),
      .rd1_data(mem_gram_rd1_unused)
  );

  ust_mem_region #(
      .ROWS (UST_N_MAX),
      .COLS (UST_L_MAX),
      .WIDTH(UST_CWIDE_W),
      .KIND (KIND_1R1W)
  ) u_hvs (
      .clk(clk),
      .wr_en(mem_memw_wr_hvs_s1 ? mem_memw_bank_wr_s1 : {UST_LANES{1'b0}}),
      .wr_row(mem_memw_row_s1),
      .wr_col(mem_memw_col_s1),
      .wr_data(mem_memw_bank_wide_s1),
      .rd0_en(mem_user_rd_hvs ? mem_user_ok : {UST_LANES{1'b0}}),
      .rd0_row(mem_user_row),
      .rd0_col(mem_user_col),
      .rd0_data(mem_hvs_rdata),
      .rd1_en({UST_LANES{1'b0}}),
      .rd1_row({CRD_BUS_W{1'b0}}),
      .rd1_col({CRD_BUS_W{1'b0}}),
      .rd1_data(mem_hvs_rd1_unused)
  );

  // read stage 1: the banks answer, pick the region and turn banks back to lanes
  reg mem_dma_rd_s1;
  reg mem_mema_rd_s1;
  reg mem_mems_rd_s1;
  reg mem_user_rd_s1;
  reg mem_chol_rd_s1;
  reg mem_dma_buf_s1;
  reg [2:0] mem_mema_region_s1;
  reg mem_mema_buf_s1;
  reg mem_mems_h_s1;
  reg mem_mems_buf_s1;
  reg [LANE_W-1:0] mem_dma_rot_s1;
  reg [LANE_W-1:0] mem_mema_rot_s1;
  reg [LANE_W-1:0] mem_mems_rot_s1;
  reg [LANE_W-1:0] mem_user_rot_s1;
  reg [LANE_W-1:0] mem_chol_rot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_dma_rd_s1  <= 1'b0;
      mem_mema_rd_s1 <= 1'b0;
      mem_mems_rd_s1 <= 1'b0;
      mem_user_rd_s1 <= 1'b0;
      mem_chol_rd_s1 <= 1'b0;
    end else begin
      mem_dma_rd_s1  <= dma_memr_req;
      mem_mema_rd_s1 <= mac_mema_req;
      mem_mems_rd_s1 <= mac_mems_req;
      mem_user_rd_s1 <= user_mem_req;
      mem_chol_rd_s1 <= chol_mem_req;
    end
  end

  always @(posedge clk) begin
    mem_dma_buf_s1 <= dma_memr_buf;
    mem_mema_region_s1 <= mac_mema_region;
    mem_mema_buf_s1 <= mac_mema_buf;
    mem_mems_h_s1 <= (mac_mems_region == UST_RGN_H);
    mem_mems_buf_s1 <= mac_mems_buf;
    mem_dma_rot_s1 <= mem_dmar_rot;
    mem_mema_rot_s1 <= mem_mema_rot;
    mem_mems_rot_s1 <= mem_mems_rot;
    mem_user_rot_s1 <= mem_user_rot;
    mem_chol_rot_s1 <= mem_chol_rot;
  end

  reg  [FP_BUS_W-1:0] mem_mema_banks;
  wire [FP_BUS_W-1:0] mem_dma_banks = mem_v_rdata[mem_dma_buf_s1];
  wire [FP_BUS_W-1:0] mem_mems_banks = mem_mems_h_s1 ? mem_h_rdata[mem_mems_buf_s1] : mem_g_rdata1;

  always @(*) begin
    case (mem_mema_region_s1)
      UST_RGN_H: mem_mema_banks = mem_h_rdata[mem_mema_buf_s1];
      UST_RGN_V: mem_mema_banks = mem_v_rdata[mem_mema_buf_s1];
      default:   mem_mema_banks = mem_g_rdata0;
    endcase
  end

  wire [FP_BUS_W-1:0] mem_dma_lanes;
  wire [FP_BUS_W-1:0] mem_mema_lanes;
  wire [FP_BUS_W-1:0] mem_mems_lanes;
  wire [BUS_W-1:0] mem_user_lanes;
  wire [BUS_W-1:0] mem_chol_lanes;

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CFP24_W),
      .BACK (0)
  ) u_dma_rd_rot (
      .amount  (mem_dma_rot_s1),
      .data_in (mem_dma_banks),
      .data_out(mem_dma_lanes)
  );

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CFP24_W),
      .BACK (0)
  ) u_mema_rd_rot (
      .amount  (mem_mema_rot_s1),
      .data_in (mem_mema_banks),
      .data_out(mem_mema_lanes)
  );

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CFP24_W),
      .BACK (0)
  ) u_mems_rd_rot (
      .amount  (mem_mems_rot_s1),
      .data_in (mem_mems_banks),
      .data_out(mem_mems_lanes)
  );

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CWIDE_W),
      .BACK (0)
  ) u_user_rd_rot (
      .amount  (mem_user_rot_s1),
      .data_in (mem_hvs_rdata),
      .data_out(mem_user_lanes)
  );

  ust_mem_rot #(
      .LANES(UST_LANES),
      .WIDTH(UST_CWIDE_W),
      .BACK (0)
  ) u_chol_rd_rot (
      .amount  (mem_chol_rot_s1),
      .data_in (mem_gram_rdata),
      .data_out(mem_chol_lanes)
  );

  // widen the fp24 lanes
  wire [BUS_W-1:0] mem_dma_wide;
  wire [BUS_W-1:0] mem_mema_wide;
  wire [BUS_W-1:0] mem_mems_wide;

  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_widen
      ust_fp_widen u_dma_re (
          .a(mem_dma_lanes[lane*UST_CFP24_W+:UST_FP24_W]),
          .y(mem_dma_wide[lane*UST_CWIDE_W+:UST_WIDE_W])
      );

      ust_fp_widen u_dma_im (
          .a(mem_dma_lanes[lane*UST_CFP24_W+UST_FP24_W+:UST_FP24_W]),
          .y(mem_dma_wide[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W])
      );

      ust_fp_widen u_mema_re (
          .a(mem_mema_lanes[lane*UST_CFP24_W+:UST_FP24_W]),
          .y(mem_mema_wide[lane*UST_CWIDE_W+:UST_WIDE_W])
      );

      ust_fp_widen u_mema_im (
          .a(mem_mema_lanes[lane*UST_CFP24_W+UST_FP24_W+:UST_FP24_W]),
          .y(mem_mema_wide[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W])
      );

      ust_fp_widen u_mems_re (
          .a(mem_mems_lanes[lane*UST_CFP24_W+:UST_FP24_W]),
          .y(mem_mems_wide[lane*UST_CWIDE_W+:UST_WIDE_W])
      );

      ust_fp_widen u_mems_im (
          .a(mem_mems_lanes[lane*UST_CFP24_W+UST_FP24_W+:UST_FP24_W]),
          .y(mem_mems_wide[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W])
      );
    end
  endgenerate

  // read stage 2: output registers
  always @(posedge clk) begin
    if (mem_dma_rd_s1) begin
      mem_dma_memr_rdata <= mem_dma_wide;
    end
    if (mem_mema_rd_s1) begin
      mem_mac_mema_rdata <= mem_mema_wide;
    end
    if (mem_mems_rd_s1) begin
      mem_mac_mems_rdata <= mem_mems_wide;
    end
    if (mem_user_rd_s1) begin
      mem_user_mem_rdata <= mem_user_lanes;
    end
    if (mem_chol_rd_s1) begin
      mem_chol_mem_rdata <= mem_chol_lanes;
    end
  end

  // V column exponent trackers, four cycles behind the write
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_vexp
      wire [EXP_BUS_W-1:0] vexp_bank_max;
      reg vexp_wr_s1;
      reg vexp_clear_s1;
      reg vexp_col_s1;
      reg [UST_IDX_W-1:0] vexp_major_s1;
      reg [VEXP_TREE_W-1:0] vexp_tree_s2;
      reg [VEXP_W-1:0] vexp_row_s2;
      reg vexp_col_s2;
      reg [UST_IDX_W-1:0] vexp_major_s2;
      reg vexp_wr_s2;
      reg vexp_clear_s2;
      reg [VEXP_W-1:0] vexp_upd_s3;
      reg vexp_wr_s3;
      reg vexp_clear_s3;
      reg [VEXP_W-1:0] vexp_track;
      wire vexp_wr = |mem_v_wr_en[buffer];
      wire vexp_col = mem_dma_wr_v[buffer] ? dma_mem_col : mac_memw_col;
      wire [UST_IDX_W-1:0] vexp_major = mem_dma_wr_v[buffer] ? dma_mem_major : mac_memw_major;

      // Exponents of each element of the write stage, zero for banks not written. Those of the
      // array's writes are formed from the wide data, because the whole narrowing is too slow to
      // share the cycle with the reduction.
      for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_bank
        wire bank_wr_s1 = mem_v_wr_en_s1[buffer][lane];
        wire [NARROW_IN_W-1:0] bank_wide_re_s1 =
            mem_memw_bank_wide_s1[lane*UST_CWIDE_W+NARROW_DROP_W-1+:NARROW_IN_W];
        wire [NARROW_IN_W-1:0] bank_wide_im_s1 =
            mem_memw_bank_wide_s1[lane*UST_CWIDE_W+UST_WIDE_W+NARROW_DROP_W-1+:NARROW_IN_W];
        wire [UST_EXP_W-1:0] bank_memw_re_s1 = narrow_exp(bank_wide_re_s1);
        wire [UST_EXP_W-1:0] bank_memw_im_s1 = narrow_exp(bank_wide_im_s1);
        wire [UST_EXP_W-1:0] bank_re_s1 = mem_dma_wr_v_s1[buffer] ?
            mem_dma_bank_data_s1[lane*UST_CFP24_W+UST_FP24_FRAC_W+:UST_EXP_W] : bank_memw_re_s1;
        wire [UST_EXP_W-1:0] bank_im_s1 = mem_dma_wr_v_s1[buffer] ?
            mem_dma_bank_data_s1[lane*UST_CFP24_W+UST_FP24_W+UST_FP24_FRAC_W+:UST_EXP_W] :
            bank_memw_im_s1;
        wire [UST_EXP_W-1:0] bank_top_s1 = (bank_im_s1 > bank_re_s1) ? bank_im_s1 : bank_re_s1;
        assign vexp_bank_max[lane*UST_EXP_W+:UST_EXP_W] =
            bank_wr_s1 ? bank_top_s1 : {UST_EXP_W{1'b0}};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vexp_wr_s1 <= 1'b0;
          vexp_clear_s1 <= 1'b0;
          vexp_wr_s2 <= 1'b0;
          vexp_clear_s2 <= 1'b0;
          vexp_wr_s3 <= 1'b0;
          vexp_clear_s3 <= 1'b0;
        end else begin
          vexp_wr_s1 <= vexp_wr;
          vexp_clear_s1 <= ctl_mem_vexp_clear && (ctl_mem_vexp_buf == buffer);
          vexp_wr_s2 <= vexp_wr_s1;
          vexp_clear_s2 <= vexp_clear_s1;
          vexp_wr_s3 <= vexp_wr_s2;
          vexp_clear_s3 <= vexp_clear_s2;
        end
      end

      always @(posedge clk) begin
        vexp_col_s1   <= vexp_col;
        vexp_major_s1 <= vexp_major;
      end

      // A column write reduces all banks to one column. The tree is cut after its first levels
      // to keep the lane compares and the column select in separate cycles.
      wire [UST_EXP_W-1:0] vexp_tree[0:2*UST_LANES-2];

      for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_leaf
        assign vexp_tree[UST_LANES-1+lane] = vexp_bank_max[lane*UST_EXP_W+:UST_EXP_W];
      end
      for (lane = VEXP_CUT - 1; lane < UST_LANES - 1; lane = lane + 1) begin : g_node
        wire [UST_EXP_W-1:0] node_left = vexp_tree[2*lane+1];
        wire [UST_EXP_W-1:0] node_right = vexp_tree[2*lane+2];
        assign vexp_tree[lane] = (node_left > node_right) ? node_left : node_right;
      end

      // a row write holds column c in bank (row + c) mod lanes, and the banks past the last
      // column are not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXP_BUS_W-1:0] vexp_row_exp;
      /* verilator lint_on UNUSEDSIGNAL */
      ust_mem_rot #(
          .LANES(UST_LANES),
          .WIDTH(UST_EXP_W),
          .BACK (0)
      ) u_vexp_rot (
          .amount  (vexp_major_s1[LANE_W-1:0]),
          .data_in (vexp_bank_max),
          .data_out(vexp_row_exp)
      );

      for (lane = 0; lane < VEXP_CUT; lane = lane + 1) begin : g_cut
        always @(posedge clk) begin
          vexp_tree_s2[lane*UST_EXP_W+:UST_EXP_W] <= vexp_tree[VEXP_CUT-1+lane];
        end
      end

      always @(posedge clk) begin
        vexp_row_s2   <= vexp_row_exp[VEXP_W-1:0];
        vexp_col_s2   <= vexp_col_s1;
        vexp_major_s2 <= vexp_major_s1;
      end

      // rest of the tree
      wire [UST_EXP_W-1:0] vexp_top[0:2*VEXP_CUT-2];

      for (lane = 0; lane < VEXP_CUT; lane = lane + 1) begin : g_top_leaf
        assign vexp_top[VEXP_CUT-1+lane] = vexp_tree_s2[lane*UST_EXP_W+:UST_EXP_W];
      end
      for (lane = 0; lane < VEXP_CUT - 1; lane = lane + 1) begin : g_top_node
        wire [UST_EXP_W-1:0] node_left = vexp_top[2*lane+1];
        wire [UST_EXP_W-1:0] node_right = vexp_top[2*lane+2];
        assign vexp_top[lane] = (node_left > node_right) ? node_left : node_right;
      end

      for (column = 0; column < UST_L_MAX; column = column + 1) begin : g_col
        wire col_hit = (vexp_major_s2 == column);
        wire [UST_EXP_W-1:0] col_upd = vexp_col_s2 ? (col_hit ? vexp_top[0] : {UST_EXP_W{1'b0}}) :
            vexp_row_s2[column*UST_EXP_W+:UST_EXP_W];
        wire [UST_EXP_W-1:0] col_old = vexp_clear_s3 ? {UST_EXP_W{1'b0}} :
            vexp_track[column*UST_EXP_W+:UST_EXP_W];
        wire [UST_EXP_W-1:0] col_new = vexp_upd_s3[column*UST_EXP_W+:UST_EXP_W];

        always @(posedge clk) begin
          vexp_upd_s3[column*UST_EXP_W+:UST_EXP_W] <= col_upd;
        end

        // a write of the clear cycle lands after the clear
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            vexp_track[column*UST_EXP_W+:UST_EXP_W] <= {UST_EXP_W{1'b0}};
          end else if (vexp_clear_s3 || vexp_wr_s3) begin
            vexp_track[column*UST_EXP_W+:UST_EXP_W] <=
                (vexp_wr_s3 && col_new > col_old) ? col_new : col_old;
          end
        end
      end

      assign mem_vexp[buffer*VEXP_W+:VEXP_W] = vexp_track;
    end
  endgenerate

endmodule
