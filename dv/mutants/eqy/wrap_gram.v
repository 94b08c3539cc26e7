module wrap_gram (
    clk,
    wr_en,
    wr_row,
    wr_col,
    wr_data,
    rd0_en,
    rd0_row,
    rd0_col,
    rd0_data
);
  `include "ust_build.vh"
  `include "ust_fmt.vh"

  localparam CRD_W = UST_IDX_W + 1;

  input clk;
  input [UST_LANES-1:0] wr_en;
  input [UST_LANES*CRD_W-1:0] wr_row;
  input [UST_LANES*CRD_W-1:0] wr_col;
  input [UST_LANES*UST_CWIDE_W-1:0] wr_data;
  input [UST_LANES-1:0] rd0_en;
  input [UST_LANES*CRD_W-1:0] rd0_row;
  input [UST_LANES*CRD_W-1:0] rd0_col;
  output [UST_LANES*UST_CWIDE_W-1:0] rd0_data;

  wire [UST_LANES*UST_CWIDE_W-1:0] rd1_unused;

  // the large build's GRAM region, the only diagonal layout
  ust_mem_region #(
      .ROWS (UST_L_MAX),
      .COLS (UST_L_MAX),
      .WIDTH(UST_CWIDE_W),
      .KIND (1)
  ) u_region (
      .clk(clk),
      .wr_en(wr_en),
      .wr_row(wr_row),
      .wr_col(wr_col),
      .wr_data(wr_data),
      .rd0_en(rd0_en),
      .rd0_row(rd0_row),
      .rd0_col(rd0_col),
      .rd0_data(rd0_data),
      .rd1_en({UST_LANES{1'b0}}),
      .rd1_row({UST_LANES * CRD_W{1'b0}}),
      .rd1_col({UST_LANES * CRD_W{1'b0}}),
      .rd1_data(rd1_unused)
  );
endmodule
