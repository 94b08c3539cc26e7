module ust_chol_rowop (
    clk,
    rowop_vec,
    rowop_mult,
    rowop_conj,
    rowop_load,
    rowop_old,
    rowop_load_row,
    rowop_mu_lane,
    rowop_mu,
    rowop_sum
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = UST_L_MAX + 1;
  localparam ROW_W = LANES * UST_CWIDE_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;

  input clk;
  input [ROW_W-1:0] rowop_vec;
  input [UST_CWIDE_W-1:0] rowop_mult;
  input rowop_conj;
  input rowop_load;
  input [ROW_W-1:0] rowop_old;
  input [ROW_W-1:0] rowop_load_row;
  input [LANES-1:0] rowop_mu_lane;
  input [UST_WIDE_W-1:0] rowop_mu;
  output [ROW_W-1:0] rowop_sum;

  genvar lane;

  // The update is old - vec * mult, or a load adding mu on the diagonal lane.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [UST_CWIDE_W-1:0] rowop_prod;
      wire [UST_CWIDE_W-1:0] rowop_neg;
      wire [UST_CWIDE_W-1:0] rowop_addend;

      ust_cmul u_cmul (
          .clk   (clk),
          .a     (rowop_vec[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .b     (rowop_mult),
          .conj_b(rowop_conj),
          .y     (rowop_prod)
      );

      assign rowop_neg = {
        ~rowop_prod[UST_WIDE_W+SIGN_BIT],
        rowop_prod[UST_WIDE_W+SIGN_BIT-1:UST_WIDE_W],
        ~rowop_prod[SIGN_BIT],
        rowop_prod[SIGN_BIT-1:0]
      };
      assign rowop_addend = !rowop_load ? rowop_neg :
          (rowop_mu_lane[lane] ? {UST_WIDE_ZERO, rowop_mu} : {UST_CWIDE_W{1'b0}});

      ust_cadd u_cadd (
          .clk(clk),
          .a  (rowop_load ? rowop_load_row[lane*UST_CWIDE_W+:UST_CWIDE_W] :
               rowop_old[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .b(rowop_addend),
          .y(rowop_sum[lane*UST_CWIDE_W+:UST_CWIDE_W])
      );
    end
  endgenerate

endmodule
