module ust_jang_mant_mul (
    clk,
    a,
    b,
    shift,
    p
);

  localparam MANT_W = 24;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam PROD_W = 2 * MANT_W;
  localparam SHIFT_W = 6;

  input clk;
  input [MANT_W-1:0] a;
  input [MANT_W-1:0] b;
  input [SHIFT_W-1:0] shift;
  output [PROD_W-1:0] p;

  // stage 1: partial products
  reg [ PART_W-1:0] mm_hh_s1;
  reg [ PART_W-1:0] mm_hl_s1;
  reg [ PART_W-1:0] mm_lh_s1;
  reg [ PART_W-1:0] mm_ll_s1;
  reg [SHIFT_W-1:0] mm_shift_s1;

  always @(posedge clk) begin
    mm_hh_s1 <= a[MANT_W-1:HALF_W] * b[MANT_W-1:HALF_W];
    mm_hl_s1 <= a[MANT_W-1:HALF_W] * b[HALF_W-1:0];
    mm_lh_s1 <= a[HALF_W-1:0] * b[MANT_W-1:HALF_W];
    mm_ll_s1 <= a[HALF_W-1:0] * b[HALF_W-1:0];
    mm_shift_s1 <= shift;
  end

  // stage 2: exact product, shifted right
  wire [PROD_W-1:0] mm_cross = {{HALF_W{1'b0}}, mm_hl_s1, {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, mm_lh_s1, {HALF_W{1'b0}}};

  reg [PROD_W-1:0] mm_p_s2;

  always @(posedge clk) begin
    mm_p_s2 <= ({mm_hh_s1, mm_ll_s1} + mm_cross) >> mm_shift_s1;
  end

  assign p = mm_p_s2;

endmodule
