module ust_chol_scale (
    clk,
    scale_row,
    scale_r,
    scale_y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PARTS = 2 * (UST_L_MAX + 1);
  localparam ROW_W = PARTS * UST_WIDE_W;

  input clk;
  input [ROW_W-1:0] scale_row;
  input [UST_WIDE_W-1:0] scale_r;
  output [ROW_W-1:0] scale_y;

  genvar part;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      ust_fp_mul u_mul (
          .clk(clk),
          .a  (scale_row[part*UST_WIDE_W+:UST_WIDE_W]),
          .b  (scale_r),
          .y  (scale_y[part*UST_WIDE_W+:UST_WIDE_W])
      );
    end
  endgenerate

endmodule
