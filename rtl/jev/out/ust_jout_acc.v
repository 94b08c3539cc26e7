module ust_jout_acc (
    clk,
    rst_n,
    start,
    length,
    sigma_list,
    sums,
    done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = UST_JEV_COLS;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam EXTRA_W = 3;
  localparam ALIGN_W = MANT_W + EXTRA_W;
  localparam SHIFT_W = 5;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] FAR_SHIFT = ALIGN_W;

  input clk;
  input rst_n;
  input start;
  input [UST_JEV_DIM_W-1:0] length;
  input [UST_JEV_LIST_W-1:0] sigma_list;
  output [UST_JEV_LIST_W-1:0] sums;
  output done;

  // S_b = S_(b-1) + sigma_b, rounded, over the list in rank order. The list falls, so every
  // sigma is at most the sum it joins and the sum's exponent grows by at most one a step.
  // Each sigma is aligned one cycle ahead to the exponent the sum had then and to one more,
  // and the add picks the alignment that the last step left, which keeps the loop to one cycle.

  // fetch
  reg [UST_JEV_DIM_W-1:0] acc_index;
  reg acc_fetch;
  reg acc_valid_f;
  reg acc_first_f;
  reg acc_last_f;
  reg [UST_JEV_COL_W-1:0] acc_slot_f;
  reg [UST_WIDE_W-2:0] acc_sigma_f;

  wire acc_fetch_last = (acc_index + 1'b1 == length);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_fetch <= 1'b0;
      acc_index <= {UST_JEV_DIM_W{1'b0}};
      acc_valid_f <= 1'b0;
    end else begin
      if (start) begin
        acc_fetch <= 1'b1;
        acc_index <= {UST_JEV_DIM_W{1'b0}};
      end else if (acc_fetch) begin
        acc_fetch <= !acc_fetch_last;
        acc_index <= acc_index + 1'b1;
      end
      acc_valid_f <= acc_fetch && !start;
    end
  end

  always @(posedge clk) begin
    acc_first_f <= (acc_index == 0);
    acc_last_f <= acc_fetch_last;
    acc_slot_f <= acc_index[UST_JEV_COL_W-1:0];
    acc_sigma_f <= sigma_list[UST_WIDE_W*acc_index[UST_JEV_COL_W-1:0]+:UST_WIDE_W-1];
  end

  // align
  reg [UST_EXP_W-1:0] acc_sum_exp;
  reg [UST_WIDE_FRAC_W-1:0] acc_sum_frac;
  reg acc_bump;

  reg acc_valid_p;
  reg acc_first_p;
  reg acc_last_p;
  reg [UST_JEV_COL_W-1:0] acc_slot_p;
  reg [UST_WIDE_W-2:0] acc_sigma_p;
  reg [ALIGN_W-1:0] acc_aligned0_p;
  reg [ALIGN_W-1:0] acc_aligned1_p;

  function [ALIGN_W-1:0] aligned;
    input [UST_WIDE_W-2:0] value;
    input [UST_EXP_W-1:0] base;
    input extra;
    reg [UST_EXP_W-1:0] shift;
    reg [2*ALIGN_W-1:0] wide;
    begin
      shift = base - value[SIGN_BIT-1:EXP_LSB] + {{(UST_EXP_W - 1) {1'b0}}, extra};
      wide = {1'b1, value[EXP_LSB-1:0], {EXTRA_W{1'b0}}, {ALIGN_W{1'b0}}} >> shift[SHIFT_W-1:0];
      if (value[SIGN_BIT-1:EXP_LSB] == EXP_ZERO) begin
        aligned = {ALIGN_W{1'b0}};
      end else if (shift >= FAR_SHIFT) begin
        aligned = {{(ALIGN_W - 1) {1'b0}}, 1'b1};
      end else begin
        aligned = {wide[2*ALIGN_W-1:ALIGN_W+1], wide[ALIGN_W] | (|wide[ALIGN_W-1:0])};
      end
    end
  endfunction

  // the sum before the first add is the first sigma, still in the align stage
  wire [UST_EXP_W-1:0] acc_base = acc_first_p ? acc_sigma_p[SIGN_BIT-1:EXP_LSB] : acc_sum_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_p <= 1'b0;
    end else begin
      acc_valid_p <= acc_valid_f;
    end
  end

  always @(posedge clk) begin
    acc_first_p <= acc_first_f;
    acc_last_p <= acc_last_f;
    acc_slot_p <= acc_slot_f;
    acc_sigma_p <= acc_sigma_f;
    acc_aligned0_p <= aligned(acc_sigma_f, acc_base, 1'b0);
    acc_aligned1_p <= aligned(acc_sigma_f, acc_base, 1'b1);
  end

  // add and round
  wire [ALIGN_W-1:0] acc_addend = acc_bump ? acc_aligned1_p : acc_aligned0_p;
  wire [ALIGN_W:0] acc_total = {2'b01, acc_sum_frac, {EXTRA_W{1'b0}}} + {1'b0, acc_addend};
  wire acc_carry = acc_total[ALIGN_W];
  wire [MANT_W-1:0] acc_mant = acc_carry ? acc_total[ALIGN_W:EXTRA_W+1] :
      acc_total[ALIGN_W-1:EXTRA_W];
  wire acc_guard = acc_carry ? acc_total[EXTRA_W] : acc_total[EXTRA_W-1];
  wire acc_sticky = acc_carry ? |acc_total[EXTRA_W-1:0] : |acc_total[EXTRA_W-2:0];
  wire [MANT_W:0] acc_mant_rnd = {1'b0, acc_mant} +
      {{MANT_W{1'b0}}, acc_guard & (acc_sticky | acc_mant[0])};
  wire [UST_EXP_W-1:0] acc_exp_new = acc_sum_exp + {{(UST_EXP_W - 1) {1'b0}}, acc_carry} +
      {{(UST_EXP_W - 1) {1'b0}}, acc_mant_rnd[MANT_W]};
  wire acc_sum_zero = (acc_sum_exp == EXP_ZERO);

  reg [UST_WIDE_W-1:0] acc_sums[0:ENTRIES-1];
  reg acc_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= acc_valid_p && acc_last_p;
    end
  end

  always @(posedge clk) begin
    acc_bump <= 1'b0;
    if (acc_valid_p && acc_first_p) begin
      acc_sum_exp <= acc_sigma_p[SIGN_BIT-1:EXP_LSB];
      acc_sum_frac <= acc_sigma_p[EXP_LSB-1:0];
      acc_sums[acc_slot_p] <= {1'b0, acc_sigma_p};
    end else if (acc_valid_p && !acc_sum_zero) begin
      acc_sum_exp <= acc_exp_new;
      acc_sum_frac <= acc_mant_rnd[UST_WIDE_FRAC_W-1:0];
      acc_bump <= (acc_exp_new != acc_sum_exp);
      acc_sums[acc_slot_p] <= {1'b0, acc_exp_new, acc_mant_rnd[UST_WIDE_FRAC_W-1:0]};
    end else if (acc_valid_p) begin
      acc_sums[acc_slot_p] <= UST_WIDE_ZERO;
    end
  end

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_sum
      assign sums[UST_WIDE_W*i+:UST_WIDE_W] = acc_sums[i];
    end
  endgenerate

  assign done = acc_done;

endmodule
