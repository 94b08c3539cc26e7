module ust_mem_addr (
    region,
    col,
    major,
    minor,
    rot,
    bank_row,
    bank_col,
    bank_ok
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = $clog2(UST_LANES);
  localparam CRD_W = UST_IDX_W + 1;

  input [2:0] region;
  input col;
  input [UST_IDX_W-1:0] major;
  input [UST_IDX_W-1:0] minor;
  output [LANE_W-1:0] rot;
  output [UST_LANES*CRD_W-1:0] bank_row;
  output [UST_LANES*CRD_W-1:0] bank_col;
  output [UST_LANES-1:0] bank_ok;

  // region shape
  reg [CRD_W-1:0] addr_rows;
  reg [CRD_W-1:0] addr_cols;

  always @(*) begin
    case (region)
      UST_RGN_H: begin
        addr_rows = UST_N_MAX;
        addr_cols = UST_M_MAX;
      end
      UST_RGN_V: begin
        addr_rows = UST_M_MAX;
        addr_cols = UST_L_MAX;
      end
      UST_RGN_G: begin
        addr_rows = UST_L_MAX;
        addr_cols = UST_M_MAX;
      end
      UST_RGN_GRAM: begin
        addr_rows = UST_L_MAX;
        addr_cols = UST_L_MAX;
      end
      default: begin
        addr_rows = UST_N_MAX;
        addr_cols = UST_L_MAX;
      end
    endcase
  end

  wire [CRD_W-1:0] addr_major = {1'b0, major};
  wire [CRD_W-1:0] addr_len = col ? addr_rows : addr_cols;
  wire [CRD_W-1:0] addr_span = col ? addr_cols : addr_rows;
  wire addr_major_ok = addr_major < addr_span;

  // element (r, c) sits in bank (r + c) mod lanes for rows and columns alike
  assign rot = major[LANE_W-1:0] + minor[LANE_W-1:0];

  // Bank b holds the element at minor + ((b - rot) mod lanes). Its low bits are
  // (b - major) mod lanes, and its top bits are those of minor, plus one where the low bits of
  // minor pass b - major. This keeps the two sums on rot off the path from minor.
  wire [LANE_W-1:0] addr_minor_lo = minor[LANE_W-1:0];
  wire [CRD_W-LANE_W-1:0] addr_minor_hi = {1'b0, minor[UST_IDX_W-1:LANE_W]};

  genvar bank;
  generate
    for (bank = 0; bank < UST_LANES; bank = bank + 1) begin : g_bank
      localparam [LANE_W-1:0] BANK = bank;
      wire [LANE_W-1:0] bank_base = BANK - major[LANE_W-1:0];
      wire bank_wrap = addr_minor_lo > bank_base;
      wire [CRD_W-1:0] bank_along = {
        addr_minor_hi + {{(CRD_W - LANE_W - 1) {1'b0}}, bank_wrap}, bank_base
      };

      assign bank_row[bank*CRD_W+:CRD_W] = col ? bank_along : addr_major;
      assign bank_col[bank*CRD_W+:CRD_W] = col ? addr_major : bank_along;
      assign bank_ok[bank] = addr_major_ok && (bank_along < addr_len);
    end
  endgenerate

endmodule
