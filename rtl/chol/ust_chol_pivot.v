module ust_chol_pivot (
    clk,
    rst_n,
    piv_clear,
    piv_start,
    piv_row,
    piv_diag,
    piv_base,
    piv_rows,
    piv_off_valid,
    piv_off,
    piv_next_valid,
    piv_next_diag,
    piv_next_base,
    piv_r_valid,
    piv_r_row,
    piv_r_fail,
    piv_r
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = UST_LAYER_W + 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_EXP_W-1:0] REL_SHIFT = 14;
  localparam OFF_DEPTH = UST_MUL_LAT + UST_ADD_LAT;
  localparam DROP_DEPTH = UST_MUL_LAT + UST_ADD_LAT;

  input clk;
  input rst_n;
  input piv_clear;
  input piv_start;
  input [IDX_W-1:0] piv_row;
  input [UST_WIDE_W-1:0] piv_diag;
  input [UST_WIDE_W-1:0] piv_base;
  input [IDX_W-1:0] piv_rows;
  input piv_off_valid;
  input [UST_CWIDE_W-1:0] piv_off;
  input piv_next_valid;
  input [UST_WIDE_W-1:0] piv_next_diag;
  input [UST_WIDE_W-1:0] piv_next_base;
  output piv_r_valid;
  output [IDX_W-1:0] piv_r_row;
  output piv_r_fail;
  output [UST_WIDE_W-1:0] piv_r;

  integer stage;

  // ordered key of a wide value, every zero maps to the same key
  function [UST_WIDE_W-1:0] order_key;
    input [UST_WIDE_W-1:0] value;
    begin
      if (value[SIGN_BIT-1:EXP_LSB] == EXP_ZERO) begin
        order_key = {1'b1, {(UST_WIDE_W - 1) {1'b0}}};
      end else if (value[SIGN_BIT]) begin
        order_key = ~value;
      end else begin
        order_key = {1'b1, value[SIGN_BIT-1:0]};
      end
    end
  endfunction

  // Rows after the first take their diagonal from a scalar update,
  // e - |a'|^2 r^2 with a' the pivot row's next element unscaled and e the
  // next row's diagonal after the step before. Each of r^2, |a'|^2 and e is
  // held until all three are in, because under interleaving the row updates
  // that deliver a' and e can land after r.
  wire piv_chain_start;
  wire [IDX_W-1:0] piv_chain_row;
  wire [UST_WIDE_W-1:0] piv_chain_diag;
  wire [UST_WIDE_W-1:0] piv_chain_base;
  wire piv_go = piv_start || piv_chain_start;
  wire [IDX_W-1:0] piv_go_row = piv_start ? piv_row : piv_chain_row;
  wire [UST_WIDE_W-1:0] piv_go_diag = piv_start ? piv_diag : piv_chain_diag;
  wire [UST_WIDE_W-1:0] piv_go_base = piv_start ? piv_base : piv_chain_base;

  // relative threshold, 2^-14 of the starting diagonal
  wire [UST_EXP_W-1:0] piv_base_exp = piv_go_base[SIGN_BIT-1:EXP_LSB];
  reg [UST_WIDE_W-1:0] piv_thr;

  always @(*) begin
    if (piv_base_exp == EXP_SAT) begin
      piv_thr = piv_go_base;
    end else if (piv_base_exp <= REL_SHIFT) begin
      piv_thr = UST_WIDE_ZERO;
    end else begin
      piv_thr = {piv_go_base[SIGN_BIT], piv_base_exp - REL_SHIFT, piv_go_base[EXP_LSB-1:0]};
    end
  end

  wire piv_fail = (order_key(piv_go_diag) <= order_key(piv_thr));

  // test stage
  reg piv_valid_s1;
  reg [IDX_W-1:0] piv_row_s1;
  reg piv_fail_s1;
  reg [UST_WIDE_W-1:0] piv_value_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_valid_s1 <= 1'b0;
      piv_row_s1   <= {IDX_W{1'b0}};
      piv_fail_s1  <= 1'b0;
    end else begin
      piv_valid_s1 <= piv_go;
      if (piv_go) begin
        piv_row_s1  <= piv_go_row;
        piv_fail_s1 <= piv_fail;
      end
    end
  end

  // a failed pivot goes on clamped to the threshold
  always @(posedge clk) begin
    if (piv_go) begin
      piv_value_s1 <= piv_fail ? piv_thr : piv_go_diag;
    end
  end

  ust_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (piv_value_s1),
      .y  (piv_r)
  );

  // tags alongside the reciprocal square root
  reg [UST_RSQRT_LAT-1:0] piv_valid_pipe;
  reg [IDX_W-1:0] piv_row_pipe[0:UST_RSQRT_LAT-1];
  reg [UST_RSQRT_LAT-1:0] piv_fail_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_valid_pipe <= {UST_RSQRT_LAT{1'b0}};
      piv_fail_pipe  <= {UST_RSQRT_LAT{1'b0}};
      for (stage = 0; stage < UST_RSQRT_LAT; stage = stage + 1) begin
        piv_row_pipe[stage] <= {IDX_W{1'b0}};
      end
    end else begin
      piv_valid_pipe  <= {piv_valid_pipe[UST_RSQRT_LAT-2:0], piv_valid_s1};
      piv_fail_pipe   <= {piv_fail_pipe[UST_RSQRT_LAT-2:0], piv_fail_s1};
      piv_row_pipe[0] <= piv_row_s1;
      for (stage = 1; stage < UST_RSQRT_LAT; stage = stage + 1) begin
        piv_row_pipe[stage] <= piv_row_pipe[stage-1];
      end
    end
  end

  assign piv_r_valid = piv_valid_pipe[UST_RSQRT_LAT-1];
  assign piv_r_fail  = piv_fail_pipe[UST_RSQRT_LAT-1];
  assign piv_r_row   = piv_row_pipe[UST_RSQRT_LAT-1];

  // |a'|^2 of the pivot row
  wire [2*UST_WIDE_W-1:0] piv_off_square;
  wire [UST_WIDE_W-1:0] piv_off_mag;
  reg [OFF_DEPTH-1:0] piv_off_pipe;
  wire piv_off_land = piv_off_pipe[OFF_DEPTH-1];

  ust_fp_mul u_off_real (
      .clk(clk),
      .a  (piv_off[UST_WIDE_W-1:0]),
      .b  (piv_off[UST_WIDE_W-1:0]),
      .y  (piv_off_square[UST_WIDE_W-1:0])
  );

  ust_fp_mul u_off_imag (
      .clk(clk),
      .a  (piv_off[UST_CWIDE_W-1:UST_WIDE_W]),
      .b  (piv_off[UST_CWIDE_W-1:UST_WIDE_W]),
      .y  (piv_off_square[2*UST_WIDE_W-1:UST_WIDE_W])
  );

  ust_fp_add u_off_mag (
      .clk(clk),
      .a  (piv_off_square[UST_WIDE_W-1:0]),
      .b  (piv_off_square[2*UST_WIDE_W-1:UST_WIDE_W]),
      .y  (piv_off_mag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_off_pipe <= {OFF_DEPTH{1'b0}};
    end else begin
      piv_off_pipe <= {piv_off_pipe[OFF_DEPTH-2:0], piv_off_valid};
    end
  end

  // r^2 of the pivot just found
  wire piv_sq_go = piv_r_valid && (piv_r_row + 1'b1 != piv_rows);
  wire [UST_WIDE_W-1:0] piv_r_square;
  reg [UST_MUL_LAT-1:0] piv_sq_pipe;
  wire piv_sq_land = piv_sq_pipe[UST_MUL_LAT-1];
  reg [IDX_W-1:0] piv_sq_row;

  ust_fp_mul u_r_square (
      .clk(clk),
      .a  (piv_r),
      .b  (piv_r),
      .y  (piv_r_square)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_sq_pipe <= {UST_MUL_LAT{1'b0}};
      piv_sq_row  <= {IDX_W{1'b0}};
    end else begin
      piv_sq_pipe <= {piv_sq_pipe[UST_MUL_LAT-2:0], piv_sq_go};
      if (piv_sq_go) begin
        piv_sq_row <= piv_r_row + 1'b1;
      end
    end
  end

  // Operands of the scalar update, each held until the update takes it. The
  // update may take r^2 and |a'|^2 in the cycle they land.
  reg piv_sq_have;
  reg piv_off_have;
  reg piv_next_have;
  reg [UST_WIDE_W-1:0] piv_sq_r;
  reg [UST_WIDE_W-1:0] piv_off_mag_r;
  reg [UST_WIDE_W-1:0] piv_next_diag_r;
  reg [UST_WIDE_W-1:0] piv_next_base_r;
  wire piv_drop_go = (piv_sq_land || piv_sq_have) && (piv_off_land || piv_off_have) &&
      piv_next_have;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_sq_have   <= 1'b0;
      piv_off_have  <= 1'b0;
      piv_next_have <= 1'b0;
    end else if (piv_clear) begin
      piv_sq_have   <= 1'b0;
      piv_off_have  <= 1'b0;
      piv_next_have <= 1'b0;
    end else begin
      piv_sq_have <= (piv_sq_have || piv_sq_land) && !piv_drop_go;
      piv_off_have <= piv_drop_go ? (piv_off_have && piv_off_land) : (piv_off_have || piv_off_land);
      if (piv_next_valid) begin
        piv_next_have <= 1'b1;
      end else if (piv_drop_go) begin
        piv_next_have <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (piv_sq_land) begin
      piv_sq_r <= piv_r_square;
    end
    if (piv_off_land && !(piv_drop_go && !piv_off_have)) begin
      piv_off_mag_r <= piv_off_mag;
    end
    if (piv_next_valid) begin
      piv_next_diag_r <= piv_next_diag;
      piv_next_base_r <= piv_next_base;
    end
  end

  // scalar update of the next diagonal
  wire [UST_WIDE_W-1:0] piv_drop;
  reg [UST_WIDE_W-1:0] piv_upd_diag;
  reg [UST_WIDE_W-1:0] piv_upd_base;
  reg [IDX_W-1:0] piv_upd_row;
  reg [DROP_DEPTH-1:0] piv_drop_pipe;

  ust_fp_mul u_drop (
      .clk(clk),
      .a  (piv_off_have ? piv_off_mag_r : piv_off_mag),
      .b  (piv_sq_land ? piv_r_square : piv_sq_r),
      .y  (piv_drop)
  );

  always @(posedge clk) begin
    if (piv_drop_go) begin
      piv_upd_diag <= piv_next_diag_r;
      piv_upd_base <= piv_next_base_r;
    end
  end

  ust_fp_add u_next_diag (
      .clk(clk),
      .a  (piv_upd_diag),
      .b  ({~piv_drop[SIGN_BIT], piv_drop[SIGN_BIT-1:0]}),
      .y  (piv_chain_diag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_drop_pipe <= {DROP_DEPTH{1'b0}};
      piv_upd_row   <= {IDX_W{1'b0}};
    end else begin
      piv_drop_pipe <= {piv_drop_pipe[DROP_DEPTH-2:0], piv_drop_go};
      if (piv_drop_go) begin
        piv_upd_row <= piv_sq_row;
      end
    end
  end

  assign piv_chain_start = piv_drop_pipe[DROP_DEPTH-1];
  assign piv_chain_row   = piv_upd_row;
  assign piv_chain_base  = piv_upd_base;

endmodule
