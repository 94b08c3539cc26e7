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
  localparam [SHIFT_W-1:0] EXTRA_POSITION = EXTRA_W;
  localparam [SHIFT_W-1:0] TOP_POSITION = ALIGN_W - 1;

  input clk;
  input rst_n;
  input start;
  input [UST_JEV_DIM_W-1:0] length;
  input [UST_JEV_LIST_W-1:0] sigma_list;
  output [UST_JEV_LIST_W-1:0] sums;
  output done;

  // S_b = S_(b-1) + sigma_b, rounded, over the list in rank order. The list falls, so every
  // sigma is at most the sum it joins and the sum's exponent grows by at most one a step.
  // Each sigma's shift is formed two cycles ahead against the exponent the sum had then, for a
  // growth of zero, one or two. The align stage takes the pair of shifts that the step before
  // it left, and the add picks the alignment that the last step left, which keeps the loop to
  // one cycle and the exponent subtract out of the align stage.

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
      acc_fetch   <= 1'b0;
      acc_index   <= {UST_JEV_DIM_W{1'b0}};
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
    acc_last_f  <= acc_fetch_last;
    acc_slot_f  <= acc_index[UST_JEV_COL_W-1:0];
    acc_sigma_f <= sigma_list[UST_WIDE_W*acc_index[UST_JEV_COL_W-1:0]+:UST_WIDE_W-1];
  end

  // shifts
  reg [UST_EXP_W-1:0] acc_sum_exp;
  reg [UST_EXP_W-1:0] acc_sum_exp1;
  reg [UST_EXP_W-1:0] acc_sum_exp2;
  reg [UST_WIDE_FRAC_W-1:0] acc_sum_frac;
  reg acc_bump;

  reg acc_valid_h;
  reg acc_first_h;
  reg acc_last_h;
  reg [UST_JEV_COL_W-1:0] acc_slot_h;
  reg [UST_WIDE_W-2:0] acc_sigma_h;
  reg [SHIFT_W-1:0] acc_shift_h[0:2];
  reg [2:0] acc_far_h;
  reg [2:0] acc_sticky_h;

  reg acc_valid_p;
  reg acc_first_p;
  reg acc_last_p;
  reg [UST_JEV_COL_W-1:0] acc_slot_p;
  reg [UST_WIDE_W-2:0] acc_sigma_p;
  reg [ALIGN_W:0] acc_addend_p[0:1][0:2];

  function [UST_EXP_W-1:0] shift_of;
    /* verilator lint_off UNUSEDSIGNAL */
    input [UST_WIDE_W-2:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    input [UST_EXP_W-1:0] base;
    input extra;
    reg [UST_EXP_W-1:0] shift;
    begin
      shift = base - value[SIGN_BIT-1:EXP_LSB] + {{(UST_EXP_W - 1) {1'b0}}, extra};
      shift_of = shift;
    end
  endfunction

  // position of the lowest one of the mantissa with its three extra bits; a shift of at least
  // this position leaves a one in the sticky bit
  function [SHIFT_W-1:0] low_one;
    input [UST_WIDE_FRAC_W-1:0] frac;
    integer k;
    begin
      low_one = TOP_POSITION;
      for (k = UST_WIDE_FRAC_W - 1; k >= 0; k = k - 1) begin
        if (frac[k]) begin
          low_one = k[SHIFT_W-1:0] + EXTRA_POSITION;
        end
      end
    end
  endfunction

  // The exponent of the sum two cycles ahead, before the growth of the two adds between: the
  // first sigma where it is still in the add or the align stage, else the sum's own.
  wire [UST_EXP_W-1:0] acc_sigma_p_exp = acc_sigma_p[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] acc_sigma_h_exp = acc_sigma_h[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] acc_base = (acc_valid_p && acc_first_p) ? acc_sigma_p_exp :
      (acc_valid_h && acc_first_h) ? acc_sigma_h_exp : acc_sum_exp;
  wire [UST_EXP_W-1:0] acc_base1 = (acc_valid_p && acc_first_p) ? acc_sigma_p_exp + 1'b1 :
      (acc_valid_h && acc_first_h) ? acc_sigma_h_exp + 1'b1 : acc_sum_exp1;
  wire [SHIFT_W-1:0] acc_low_one = low_one(acc_sigma_f[EXP_LSB-1:0]);
  wire [UST_EXP_W-1:0] acc_shift[0:2];

  assign acc_shift[0] = shift_of(acc_sigma_f, acc_base, 1'b0);
  assign acc_shift[1] = shift_of(acc_sigma_f, acc_base, 1'b1);
  assign acc_shift[2] = shift_of(acc_sigma_f, acc_base1, 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_h <= 1'b0;
    end else begin
      acc_valid_h <= acc_valid_f;
    end
  end

  integer growth;

  always @(posedge clk) begin
    acc_first_h <= acc_first_f;
    acc_last_h  <= acc_last_f;
    acc_slot_h  <= acc_slot_f;
    acc_sigma_h <= acc_sigma_f;
    for (growth = 0; growth < 3; growth = growth + 1) begin
      acc_shift_h[growth]  <= acc_shift[growth][SHIFT_W-1:0];
      acc_far_h[growth]    <= (acc_shift[growth] >= FAR_SHIFT);
      acc_sticky_h[growth] <= (acc_shift[growth][SHIFT_W-1:0] >= acc_low_one);
    end
  end

  // align
  function [ALIGN_W-1:0] aligned;
    input [UST_WIDE_W-2:0] value;
    input [SHIFT_W-1:0] shift;
    input far;
    input sticky;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*ALIGN_W-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {1'b1, value[EXP_LSB-1:0], {EXTRA_W{1'b0}}, {ALIGN_W{1'b0}}} >> shift;
      if (value[SIGN_BIT-1:EXP_LSB] == EXP_ZERO) begin
        aligned = {ALIGN_W{1'b0}};
      end else if (far) begin
        aligned = {{(ALIGN_W - 1) {1'b0}}, 1'b1};
      end else begin
        aligned = {wide[2*ALIGN_W-1:ALIGN_W+1], sticky};
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_p <= 1'b0;
    end else begin
      acc_valid_p <= acc_valid_h;
    end
  end

  always @(posedge clk) begin
    acc_first_p <= acc_first_h;
    acc_last_p  <= acc_last_h;
    acc_slot_p  <= acc_slot_h;
    acc_sigma_p <= acc_sigma_h;
  end

  // The rounding constants join each alignment here, off the loop, so that every sum in the
  // loop is a plain add of two terms.
  localparam [ALIGN_W:0] ADD_LOW = 1 << EXTRA_W;
  localparam [ALIGN_W:0] ADD_HIGH = 1 << (EXTRA_W + 1);

  genvar extra;
  generate
    for (extra = 0; extra < 2; extra = extra + 1) begin : g_align
      wire [SHIFT_W-1:0] acc_pick_shift = acc_bump ? acc_shift_h[extra+1] : acc_shift_h[extra];
      wire acc_pick_far = acc_bump ? acc_far_h[extra+1] : acc_far_h[extra];
      wire acc_pick_sticky = acc_bump ? acc_sticky_h[extra+1] : acc_sticky_h[extra];
      wire [ALIGN_W:0] acc_aligned = {
        1'b0, aligned(acc_sigma_h, acc_pick_shift, acc_pick_far, acc_pick_sticky)
      };

      always @(posedge clk) begin
        acc_addend_p[extra][0] <= acc_aligned;
        acc_addend_p[extra][1] <= acc_aligned + ADD_LOW;
        acc_addend_p[extra][2] <= acc_aligned + ADD_HIGH;
      end
    end
  endgenerate

  // add and round for both alignments; the sum and both rounded sums are formed at once, and
  // the alignment that the last step left is picked at the end, so the loop holds one add and
  // a select
  localparam TOTAL_W = ALIGN_W + 2;

  wire [TOTAL_W-1:0] acc_augend = {3'b001, acc_sum_frac, {EXTRA_W{1'b0}}};
  wire [1:0] acc_up_of;
  wire [UST_WIDE_FRAC_W-1:0] acc_frac_of[0:1];

  generate
    for (extra = 0; extra < 2; extra = extra + 1) begin : g_add
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TOTAL_W-1:0] acc_total = acc_augend + {1'b0, acc_addend_p[extra][0]};
      wire [TOTAL_W-1:0] acc_total_low = acc_augend + {1'b0, acc_addend_p[extra][1]};
      wire [TOTAL_W-1:0] acc_total_high = acc_augend + {1'b0, acc_addend_p[extra][2]};
      /* verilator lint_on UNUSEDSIGNAL */
      wire acc_carry = acc_total[ALIGN_W];
      wire acc_round_high = acc_total[EXTRA_W] & (|acc_total[EXTRA_W-1:0] | acc_total[EXTRA_W+1]);
      wire acc_round_low = acc_total[EXTRA_W-1] & (|acc_total[EXTRA_W-2:0] | acc_total[EXTRA_W]);
      // without a carry, rounding up can still reach 2 (the low rounded sum carries)
      wire acc_low_over = acc_round_low & acc_total_low[ALIGN_W];

      // the sum at most doubles, so the carry and the rounding overflow never come together,
      // and the new exponent is one of two held values
      assign acc_up_of[extra] = acc_carry | acc_low_over;
      assign acc_frac_of[extra] = acc_carry ?
          (acc_round_high ? acc_total_high[ALIGN_W-1:EXTRA_W+1] :
           acc_total[ALIGN_W-1:EXTRA_W+1]) :
          acc_low_over ? acc_total_low[ALIGN_W-1:EXTRA_W+1] :
          acc_round_low ? acc_total_low[ALIGN_W-2:EXTRA_W] : acc_total[ALIGN_W-2:EXTRA_W];
    end
  endgenerate

  wire acc_up = acc_bump ? acc_up_of[1] : acc_up_of[0];
  wire [UST_WIDE_FRAC_W-1:0] acc_frac_new = acc_bump ? acc_frac_of[1] : acc_frac_of[0];
  wire acc_sum_zero = (acc_sum_exp == EXP_ZERO);

  reg acc_written;
  reg acc_last_s;
  reg [UST_JEV_COL_W-1:0] acc_slot_s;

  // The store of the sums reads copies of the sum registers, so that the loop's own registers
  // drive only the adds and not the write of all 64 entries. keep stops synthesis from merging
  // the copies back.
  (* keep *) reg [UST_EXP_W-1:0] acc_store_exp;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] acc_store_frac;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_written <= 1'b0;
    end else begin
      acc_written <= acc_valid_p;
    end
  end

  always @(posedge clk) begin
    acc_bump   <= 1'b0;
    acc_last_s <= acc_last_p;
    acc_slot_s <= acc_slot_p;
    if (acc_valid_p && acc_first_p) begin
      acc_sum_exp <= acc_sigma_p[SIGN_BIT-1:EXP_LSB];
      acc_sum_exp1 <= acc_sigma_p[SIGN_BIT-1:EXP_LSB] + 1'b1;
      acc_sum_exp2 <= acc_sigma_p[SIGN_BIT-1:EXP_LSB] + {{(UST_EXP_W - 2) {1'b0}}, 2'd2};
      acc_sum_frac <= acc_sigma_p[EXP_LSB-1:0];
      acc_store_exp <= acc_sigma_p[SIGN_BIT-1:EXP_LSB];
      acc_store_frac <= acc_sigma_p[EXP_LSB-1:0];
    end else if (acc_valid_p && !acc_sum_zero) begin
      acc_sum_exp <= acc_up ? acc_sum_exp1 : acc_sum_exp;
      acc_sum_exp1 <= acc_up ? acc_sum_exp2 : acc_sum_exp1;
      acc_sum_exp2 <= acc_up ? acc_sum_exp2 + 1'b1 : acc_sum_exp2;
      acc_sum_frac <= acc_frac_new;
      acc_store_exp <= acc_up ? acc_sum_exp1 : acc_sum_exp;
      acc_store_frac <= acc_frac_new;
      acc_bump <= acc_up;
    end
  end

  // each sum is stored a cycle after it forms, off the loop
  reg [UST_WIDE_W-1:0] acc_sums[0:ENTRIES-1];
  reg acc_done;

  always @(posedge clk) begin
    if (acc_written) begin
      acc_sums[acc_slot_s] <= {1'b0, acc_store_exp, acc_store_frac};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= acc_written && acc_last_s;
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
