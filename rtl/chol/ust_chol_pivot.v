module ust_chol_pivot (
    clk,
    rst_n,
    piv_start,
    piv_row,
    piv_diag,
    piv_first,
    piv_thr,
    piv_valid,
    piv_out_row,
    piv_soon_row,
    piv_soon_valid,
    piv_soon_fail,
    piv_fail,
    piv_r,
    piv_q,
    piv_diag_q_next,
    piv_clamp_q_next
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = UST_LAYER_W + 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam LAT = UST_RECIP_RSQRT_LAT;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_EXP_W-1:0] REL_SHIFT = 14;

  input clk;
  input rst_n;
  input piv_start;
  input [IDX_W-1:0] piv_row;
  input [UST_WIDE_W-1:0] piv_diag;
  input piv_first;
  input [UST_WIDE_W-1:0] piv_thr;
  output piv_valid;
  output [IDX_W-1:0] piv_out_row;
  output [IDX_W-1:0] piv_soon_row;
  output piv_soon_valid;
  output piv_soon_fail;
  output piv_fail;
  output [UST_WIDE_W-1:0] piv_r;
  output [UST_XWIDE_W-1:0] piv_q;
  output [UST_XWIDE_W-1:0] piv_diag_q_next;
  output [UST_XWIDE_W-1:0] piv_clamp_q_next;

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

  // The threshold of row 0 is taken from its own diagonal, which fails only
  // when it is zero, negative or saturated. Later rows bring their threshold
  // ready from the starting diagonals.
  wire [ UST_EXP_W-1:0] piv_diag_exp = piv_diag[SIGN_BIT-1:EXP_LSB];
  reg  [UST_WIDE_W-1:0] piv_own_thr;

  always @(*) begin
    if (piv_diag_exp == EXP_SAT) begin
      piv_own_thr = piv_diag;
    end else if (piv_diag_exp <= REL_SHIFT) begin
      piv_own_thr = UST_WIDE_ZERO;
    end else begin
      piv_own_thr = {piv_diag[SIGN_BIT], piv_diag_exp - REL_SHIFT, piv_diag[EXP_LSB-1:0]};
    end
  end

  // The test shares the first stage with the tables, and a failed pivot goes
  // on clamped. The landing diagonal and its threshold each have an evaluator
  // of their own and the registered test picks between them at the output, so
  // the compare never sits in front of the tables.
  wire piv_first_below = piv_diag[SIGN_BIT] || (piv_diag_exp == EXP_ZERO) ||
      (piv_diag_exp == EXP_SAT);
  wire piv_below = piv_first ? piv_first_below : (order_key(piv_diag) <= order_key(piv_thr));
  wire [UST_WIDE_W-1:0] piv_clamp = piv_first ? piv_own_thr : piv_thr;
  wire [UST_WIDE_W-1:0] piv_diag_r;
  wire [UST_XWIDE_W-1:0] piv_diag_q;
  wire [UST_WIDE_W-1:0] piv_clamp_r;
  wire [UST_XWIDE_W-1:0] piv_clamp_q;

  ust_fp_recip_rsqrt u_recip_rsqrt (
      .clk   (clk),
      .a     (piv_diag),
      .r     (piv_diag_r),
      .q     (piv_diag_q),
      .q_next(piv_diag_q_next)
  );

  ust_fp_recip_rsqrt u_clamp_rsqrt (
      .clk   (clk),
      .a     (piv_clamp),
      .r     (piv_clamp_r),
      .q     (piv_clamp_q),
      .q_next(piv_clamp_q_next)
  );

  // tags alongside
  reg [LAT-1:0] piv_valid_pipe;
  reg [LAT-1:0] piv_fail_pipe;
  reg [IDX_W-1:0] piv_row_pipe[0:LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_valid_pipe <= {LAT{1'b0}};
      piv_fail_pipe  <= {LAT{1'b0}};
      for (stage = 0; stage < LAT; stage = stage + 1) begin
        piv_row_pipe[stage] <= {IDX_W{1'b0}};
      end
    end else begin
      piv_valid_pipe  <= {piv_valid_pipe[LAT-2:0], piv_start};
      piv_fail_pipe   <= {piv_fail_pipe[LAT-2:0], piv_start && piv_below};
      piv_row_pipe[0] <= piv_row;
      for (stage = 1; stage < LAT; stage = stage + 1) begin
        piv_row_pipe[stage] <= piv_row_pipe[stage-1];
      end
    end
  end

  assign piv_r = piv_fail_pipe[LAT-1] ? piv_clamp_r : piv_diag_r;
  assign piv_q = piv_fail_pipe[LAT-1] ? piv_clamp_q : piv_diag_q;

  assign piv_valid   = piv_valid_pipe[LAT-1];
  assign piv_fail    = piv_fail_pipe[LAT-1];
  assign piv_out_row = piv_row_pipe[LAT-1];
  assign piv_soon_row = piv_row_pipe[LAT-2];
  assign piv_soon_valid = piv_valid_pipe[LAT-2];
  assign piv_soon_fail = piv_fail_pipe[LAT-2];

endmodule
