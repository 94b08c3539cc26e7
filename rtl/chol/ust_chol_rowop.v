module ust_chol_rowop (
    clk,
    rowop_vec,
    rowop_mult,
    rowop_cross,
    rowop_conj,
    rowop_scale,
    rowop_load,
    rowop_old,
    rowop_load_row,
    rowop_sum
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = UST_L_MAX + 1;
  localparam ROW_W = LANES * UST_CWIDE_W;

  input clk;
  input [ROW_W-1:0] rowop_vec;
  input [LANES*UST_CWIDE_W-1:0] rowop_mult;
  input [LANES*UST_CWIDE_W-1:0] rowop_cross;
  input [LANES-1:0] rowop_conj;
  input [2*LANES*UST_XWIDE_W-1:0] rowop_scale;
  input [LANES-1:0] rowop_load;
  input [ROW_W-1:0] rowop_old;
  input [ROW_W-1:0] rowop_load_row;
  output [ROW_W-1:0] rowop_sum;

  genvar lane;

  // The update is old - scale (mult vec). The scale, load and old come with
  // the product, UST_CMUL_LAT after vec and mult. A lane left alone or a load
  // comes with a zero scale, which passes old (or the load row) unchanged. The
  // scale comes twice a lane, one copy for each half.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [UST_CXWIDE_W-1:0] rowop_prod;
      wire [UST_CWIDE_W-1:0] rowop_base = rowop_load[lane] ?
          rowop_load_row[lane*UST_CWIDE_W+:UST_CWIDE_W] : rowop_old[lane*UST_CWIDE_W+:UST_CWIDE_W];
      wire [UST_XWIDE_W-1:0] rowop_real_scale = rowop_scale[2*lane*UST_XWIDE_W+:UST_XWIDE_W];
      wire [UST_XWIDE_W-1:0] rowop_imag_scale = rowop_scale[(2*lane+1)*UST_XWIDE_W+:UST_XWIDE_W];

      ust_cmul #(
          .OUT_EXP_W(UST_XEXP_W)
      ) u_cmul (
          .clk    (clk),
          .a      (rowop_vec[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .b      (rowop_mult[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .b_cross(rowop_cross[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .conj_b (rowop_conj[lane]),
          .y      (rowop_prod)
      );

      ust_fp_fms #(
          .PROD_EXP_W(UST_XEXP_W)
      ) u_real (
          .clk(clk),
          .c  (rowop_base[UST_WIDE_W-1:0]),
          .a  (rowop_prod[UST_XWIDE_W-1:0]),
          .b  (rowop_real_scale),
          .y  (rowop_sum[lane*UST_CWIDE_W+:UST_WIDE_W])
      );

      ust_fp_fms #(
          .PROD_EXP_W(UST_XEXP_W)
      ) u_imag (
          .clk(clk),
          .c  (rowop_base[UST_CWIDE_W-1:UST_WIDE_W]),
          .a  (rowop_prod[UST_CXWIDE_W-1:UST_XWIDE_W]),
          .b  (rowop_imag_scale),
          .y  (rowop_sum[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W])
      );
    end
  endgenerate

endmodule
