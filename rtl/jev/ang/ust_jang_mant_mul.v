module ust_jang_mant_mul (
    clk,
    a,
    b,
    shift,
    p
);

  // With SPLIT set, the partial products take two cycles (12 x 6 bits, then 12 x 12) and the
  // product comes one cycle later, for an operand that drives several multipliers.
  parameter SPLIT = 0;

  localparam MANT_W = 24;
  localparam HALF_W = MANT_W / 2;
  localparam QUARTER_W = HALF_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam SUB_W = HALF_W + QUARTER_W;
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

  generate
    if (SPLIT) begin : g_split
      wire [QUARTER_W-1:0] mm_b_part[0:3];
      reg [SUB_W-1:0] mm_high_sub_s0[0:3];
      reg [SUB_W-1:0] mm_low_sub_s0[0:3];
      reg [SHIFT_W-1:0] mm_shift_s0;
      integer part;

      assign mm_b_part[0] = b[QUARTER_W-1:0];
      assign mm_b_part[1] = b[HALF_W-1:QUARTER_W];
      assign mm_b_part[2] = b[HALF_W+QUARTER_W-1:HALF_W];
      assign mm_b_part[3] = b[MANT_W-1:HALF_W+QUARTER_W];

      always @(posedge clk) begin
        for (part = 0; part < 4; part = part + 1) begin
          mm_high_sub_s0[part] <= a[MANT_W-1:HALF_W] * mm_b_part[part];
          mm_low_sub_s0[part]  <= a[HALF_W-1:0] * mm_b_part[part];
        end
        mm_shift_s0 <= shift;
      end

      always @(posedge clk) begin
        mm_hh_s1 <= {mm_high_sub_s0[3], {QUARTER_W{1'b0}}} + {{QUARTER_W{1'b0}}, mm_high_sub_s0[2]};
        mm_hl_s1 <= {mm_high_sub_s0[1], {QUARTER_W{1'b0}}} + {{QUARTER_W{1'b0}}, mm_high_sub_s0[0]};
        mm_lh_s1 <= {mm_low_sub_s0[3], {QUARTER_W{1'b0}}} + {{QUARTER_W{1'b0}}, mm_low_sub_s0[2]};
        mm_ll_s1 <= {mm_low_sub_s0[1], {QUARTER_W{1'b0}}} + {{QUARTER_W{1'b0}}, mm_low_sub_s0[0]};
        mm_shift_s1 <= mm_shift_s0;
      end
    end else begin : g_whole
      always @(posedge clk) begin
        mm_hh_s1 <= a[MANT_W-1:HALF_W] * b[MANT_W-1:HALF_W];
        mm_hl_s1 <= a[MANT_W-1:HALF_W] * b[HALF_W-1:0];
        mm_lh_s1 <= a[HALF_W-1:0] * b[MANT_W-1:HALF_W];
        mm_ll_s1 <= a[HALF_W-1:0] * b[HALF_W-1:0];
        mm_shift_s1 <= shift;
      end
    end
  endgenerate

  // stage 2: exact product, shifted right
  wire [PROD_W-1:0] mm_cross = {{HALF_W{1'b0}}, mm_hl_s1, {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, mm_lh_s1, {HALF_W{1'b0}}};

  reg [PROD_W-1:0] mm_p_s2;

  always @(posedge clk) begin
    mm_p_s2 <= ({mm_hh_s1, mm_ll_s1} + mm_cross) >> mm_shift_s1;
  end

  assign p = mm_p_s2;

endmodule
