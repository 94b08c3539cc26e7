module ust_mem_region #(
    parameter ROWS  = 64,
    parameter COLS  = 64,
    parameter WIDTH = 48,
    parameter KIND  = 0
) (
    clk,
    wr_en,
    wr_row,
    wr_col,
    wr_data,
    rd0_en,
    rd0_row,
    rd0_col,
    rd0_data,
    rd1_en,
    rd1_row,
    rd1_col,
    rd1_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // storage kinds
  localparam KIND_1P = 0;
  localparam KIND_1R1W = 1;
  localparam KIND_2R1W = 2;

  localparam CRD_W = UST_IDX_W + 1;
  localparam LANE_W = $clog2(UST_LANES);
  localparam ROW_W = $clog2(ROWS);
  localparam COL_W = $clog2(COLS);

  // bank layouts
  localparam LAYOUT_ROW_MAJOR = 0;
  localparam LAYOUT_COL_MAJOR = 1;
  localparam LAYOUT_DIAG = 2;
  localparam LAYOUT = (ROWS >= UST_LANES) ? LAYOUT_ROW_MAJOR :
      (COLS >= UST_LANES) ? LAYOUT_COL_MAJOR : LAYOUT_DIAG;

  // every port carries the coordinates of the largest region and a spare read port, and each
  // layout and storage kind uses only its own bits
  /* verilator lint_off UNUSEDSIGNAL */

  input clk;
  input [UST_LANES-1:0] wr_en;
  input [UST_LANES*CRD_W-1:0] wr_row;
  input [UST_LANES*CRD_W-1:0] wr_col;
  input [UST_LANES*WIDTH-1:0] wr_data;
  input [UST_LANES-1:0] rd0_en;
  input [UST_LANES*CRD_W-1:0] rd0_row;
  input [UST_LANES*CRD_W-1:0] rd0_col;
  output [UST_LANES*WIDTH-1:0] rd0_data;
  input [UST_LANES-1:0] rd1_en;
  input [UST_LANES*CRD_W-1:0] rd1_row;
  input [UST_LANES*CRD_W-1:0] rd1_col;
  output [UST_LANES*WIDTH-1:0] rd1_data;

  // rows of one diagonal bank, for shapes narrower than the lanes both ways
  function integer diag_first;
    input integer bank;
    begin
      diag_first = (bank > COLS - 1) ? bank - (COLS - 1) : 0;
    end
  endfunction

  function integer diag_last;
    input integer bank;
    begin
      diag_last = (bank < ROWS - 1) ? bank : ROWS - 1;
    end
  endfunction

  genvar bank;
  generate
    if (LAYOUT == LAYOUT_DIAG && ROWS + COLS - 1 > UST_LANES) begin : g_bad_shape
      // a diagonal bank would wrap onto a second diagonal
      ust_mem_region_shape_unsupported u_error ();
    end

    for (bank = 0; bank < UST_LANES; bank = bank + 1) begin : g_bank
      localparam FIRST = (LAYOUT == LAYOUT_DIAG) ? diag_first(bank) : 0;
      localparam LAST = (LAYOUT == LAYOUT_DIAG) ? diag_last(bank) : 0;
      localparam DEPTH = (LAYOUT == LAYOUT_DIAG) ? LAST - FIRST + 1 : ROWS * COLS / UST_LANES;
      localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

      wire [ CRD_W-1:0] bank_wr_row = wr_row[bank*CRD_W+:CRD_W];
      wire [ CRD_W-1:0] bank_wr_col = wr_col[bank*CRD_W+:CRD_W];
      wire [ CRD_W-1:0] bank_rd0_row = rd0_row[bank*CRD_W+:CRD_W];
      wire [ CRD_W-1:0] bank_rd0_col = rd0_col[bank*CRD_W+:CRD_W];
      wire [ CRD_W-1:0] bank_rd1_row = rd1_row[bank*CRD_W+:CRD_W];
      wire [ CRD_W-1:0] bank_rd1_col = rd1_col[bank*CRD_W+:CRD_W];
      wire [ADDR_W-1:0] bank_wr_addr;
      wire [ADDR_W-1:0] bank_rd0_addr;
      wire [ADDR_W-1:0] bank_rd1_addr;

      // element address inside the bank
      if (DEPTH < 1) begin : g_empty
        assign bank_wr_addr  = {ADDR_W{1'b0}};
        assign bank_rd0_addr = {ADDR_W{1'b0}};
        assign bank_rd1_addr = {ADDR_W{1'b0}};
      end else if (LAYOUT == LAYOUT_DIAG) begin : g_diag
        localparam [CRD_W-1:0] BASE = FIRST[CRD_W-1:0];
        wire [CRD_W-1:0] diag_wr = bank_wr_row - BASE;
        wire [CRD_W-1:0] diag_rd0 = bank_rd0_row - BASE;
        wire [CRD_W-1:0] diag_rd1 = bank_rd1_row - BASE;
        assign bank_wr_addr  = diag_wr[ADDR_W-1:0];
        assign bank_rd0_addr = diag_rd0[ADDR_W-1:0];
        assign bank_rd1_addr = diag_rd1[ADDR_W-1:0];
      end else if (LAYOUT == LAYOUT_ROW_MAJOR && ROWS > UST_LANES) begin : g_rows
        assign bank_wr_addr  = {bank_wr_row[ROW_W-1:LANE_W], bank_wr_col[COL_W-1:0]};
        assign bank_rd0_addr = {bank_rd0_row[ROW_W-1:LANE_W], bank_rd0_col[COL_W-1:0]};
        assign bank_rd1_addr = {bank_rd1_row[ROW_W-1:LANE_W], bank_rd1_col[COL_W-1:0]};
      end else if (LAYOUT == LAYOUT_ROW_MAJOR) begin : g_one_row
        assign bank_wr_addr  = bank_wr_col[COL_W-1:0];
        assign bank_rd0_addr = bank_rd0_col[COL_W-1:0];
        assign bank_rd1_addr = bank_rd1_col[COL_W-1:0];
      end else if (COLS > UST_LANES) begin : g_cols
        assign bank_wr_addr  = {bank_wr_col[COL_W-1:LANE_W], bank_wr_row[ROW_W-1:0]};
        assign bank_rd0_addr = {bank_rd0_col[COL_W-1:LANE_W], bank_rd0_row[ROW_W-1:0]};
        assign bank_rd1_addr = {bank_rd1_col[COL_W-1:LANE_W], bank_rd1_row[ROW_W-1:0]};
      end else begin : g_one_col
        assign bank_wr_addr  = bank_wr_row[ROW_W-1:0];
        assign bank_rd0_addr = bank_rd0_row[ROW_W-1:0];
        assign bank_rd1_addr = bank_rd1_row[ROW_W-1:0];
      end

      // bank storage
      if (DEPTH < 1) begin : g_none
        assign rd0_data[bank*WIDTH+:WIDTH] = {WIDTH{1'b0}};
        assign rd1_data[bank*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end else if (KIND == KIND_1P) begin : g_1p
        // the one port serves the write when both ask
        wire [ADDR_W-1:0] bank_addr = wr_en[bank] ? bank_wr_addr : bank_rd0_addr;
        ust_ram_1p #(
            .DEPTH(DEPTH),
            .WIDTH(WIDTH)
        ) u_ram (
            .clk(clk),
            .en(wr_en[bank] | rd0_en[bank]),
            .we(wr_en[bank]),
            .addr(bank_addr),
            .wdata(wr_data[bank*WIDTH+:WIDTH]),
            .rdata(rd0_data[bank*WIDTH+:WIDTH])
        );
        assign rd1_data[bank*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end else if (KIND == KIND_1R1W) begin : g_1r1w
        ust_ram_1r1w #(
            .DEPTH(DEPTH),
            .WIDTH(WIDTH),
            .ADDR_REG(1)
        ) u_ram (
            .clk(clk),
            .wr_en(wr_en[bank]),
            .wr_addr(bank_wr_addr),
            .wr_data(wr_data[bank*WIDTH+:WIDTH]),
            .rd_en(rd0_en[bank]),
            .rd_addr(bank_rd0_addr),
            .rd_data(rd0_data[bank*WIDTH+:WIDTH])
        );
        assign rd1_data[bank*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end else if (KIND == KIND_2R1W) begin : g_2r1w
        ust_ram_2r1w #(
            .DEPTH(DEPTH),
            .WIDTH(WIDTH),
            .ADDR_REG(1)
        ) u_ram (
            .clk(clk),
            .wr_en(wr_en[bank]),
            .wr_addr(bank_wr_addr),
            .wr_data(wr_data[bank*WIDTH+:WIDTH]),
            .rd0_en(rd0_en[bank]),
            .rd0_addr(bank_rd0_addr),
            .rd0_data(rd0_data[bank*WIDTH+:WIDTH]),
            .rd1_en(rd1_en[bank]),
            .rd1_addr(bank_rd1_addr),
            .rd1_data(rd1_data[bank*WIDTH+:WIDTH])
        );
      end
    end
  endgenerate

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
