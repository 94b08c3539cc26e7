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

  wire [UST_LANES*UST_CWIDE_W-1:0] rd0_region;
  wire [UST_LANES*UST_CWIDE_W-1:0] rd1_unused;

  // Assumption at the region's ports: an enabled lane b addresses an element (r, c) with
  // r < L_max, c < L_max and r + c = b, as bank_ok of ust_mem_addr gives. A request that breaks
  // it is dropped here, so the proof covers every request sequence that meets it.
  wire [UST_LANES-1:0] fit_wr;
  wire [UST_LANES-1:0] fit_rd0;

  genvar lane;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_fit
      wire [CRD_W-1:0] wr_r = wr_row[lane*CRD_W+:CRD_W];
      wire [CRD_W-1:0] wr_c = wr_col[lane*CRD_W+:CRD_W];
      wire [CRD_W-1:0] rd_r = rd0_row[lane*CRD_W+:CRD_W];
      wire [CRD_W-1:0] rd_c = rd0_col[lane*CRD_W+:CRD_W];
      assign fit_wr[lane] = (wr_r < UST_L_MAX) && (wr_c < UST_L_MAX) && (wr_r + wr_c == lane);
      assign fit_rd0[lane] = (rd_r < UST_L_MAX) && (rd_c < UST_L_MAX) && (rd_r + rd_c == lane);
    end
  endgenerate

  // Lanes read in the cycle before. Read data is compared on these lanes only, because a lane
  // that was not read returns unspecified data. The register starts at zero, as no lane was read
  // before the first cycle.
  reg [UST_LANES-1:0] rd0_seen = {UST_LANES{1'b0}};

  always @(posedge clk) begin
    rd0_seen <= rd0_en & fit_rd0;
  end

  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_seen
      assign rd0_data[lane*UST_CWIDE_W+:UST_CWIDE_W] =
          rd0_region[lane*UST_CWIDE_W+:UST_CWIDE_W] & {UST_CWIDE_W{rd0_seen[lane]}};
    end
  endgenerate

  // the large build's GRAM region, the only diagonal layout
  ust_mem_region #(
      .ROWS (UST_L_MAX),
      .COLS (UST_L_MAX),
      .WIDTH(UST_CWIDE_W),
      .KIND (1)
  ) u_region (
      .clk(clk),
      .wr_en(wr_en & fit_wr),
      .wr_row(wr_row),
      .wr_col(wr_col),
      .wr_data(wr_data),
      .rd0_en(rd0_en & fit_rd0),
      .rd0_row(rd0_row),
      .rd0_col(rd0_col),
      .rd0_data(rd0_region),
      .rd1_en({UST_LANES{1'b0}}),
      .rd1_row({UST_LANES * CRD_W{1'b0}}),
      .rd1_col({UST_LANES * CRD_W{1'b0}}),
      .rd1_data(rd1_unused)
  );
endmodule
