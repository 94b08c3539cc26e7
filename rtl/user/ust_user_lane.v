module ust_user_lane #(
    parameter TAG_W = 6
) (
    clk,
    rst_n,
    lane_issue,
    lane_a,
    lane_b,
    lane_tag,
    lane_read_tag,
    lane_acc,
    lane_wb,
    lane_wb_tag,
    lane_wb_data
);

  /* verilator lint_off UNUSEDPARAM */
  // only the widths and latencies are used here
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = UST_WIDE_W;
  localparam CW = UST_CWIDE_W;
  localparam FW = UST_WIDE_FRAC_W;

  input clk;
  input rst_n;
  input lane_issue;
  input [CW-1:0] lane_a;
  input [CW-1:0] lane_b;
  input [TAG_W-1:0] lane_tag;
  output [TAG_W-1:0] lane_read_tag;
  input [CW-1:0] lane_acc;
  output lane_wb;
  output [TAG_W-1:0] lane_wb_tag;
  output [CW-1:0] lane_wb_data;

  // product a conj(b)
  reg mul_vld_s1;
  (* keep *) reg [W-1:0] mul_rr_a_s1;
  (* keep *) reg [W-1:0] mul_rr_b_s1;
  (* keep *) reg [W-1:0] mul_ii_a_s1;
  (* keep *) reg [W-1:0] mul_ii_b_s1;
  (* keep *) reg [W-1:0] mul_ri_a_s1;
  (* keep *) reg [W-1:0] mul_ri_b_s1;
  (* keep *) reg [W-1:0] mul_ir_a_s1;
  (* keep *) reg [W-1:0] mul_ir_b_s1;
  (* keep *) reg [FW-1:0] mul_rr_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_rr_b_cross_s1;
  (* keep *) reg [FW-1:0] mul_ii_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_ii_b_cross_s1;
  (* keep *) reg [FW-1:0] mul_ri_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_ri_b_cross_s1;
  (* keep *) reg [FW-1:0] mul_ir_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_ir_b_cross_s1;
  reg [TAG_W-1:0] mul_tag_s1;
  reg [UST_CMUL_LAT-1:0] mul_pipe;
  reg [TAG_W*UST_CMUL_LAT-1:0] mul_tag_pipe;
  wire [W-1:0] mul_rr;
  wire [W-1:0] mul_ii;
  wire [W-1:0] mul_ri;
  wire [W-1:0] mul_ir;
  wire [CW-1:0] mul_y;

  // running sum, read back from the accumulator the product belongs to
  reg sum_vld_s1;
  reg [CW-1:0] sum_a_s1;
  reg [CW-1:0] sum_b_s1;
  reg [TAG_W-1:0] sum_tag_s1;
  reg [UST_ADD_LAT-1:0] sum_pipe;
  reg [TAG_W*UST_ADD_LAT-1:0] sum_tag_pipe;

  wire lane_read = mul_pipe[UST_CMUL_LAT-1];
  assign lane_read_tag = mul_tag_pipe[TAG_W*UST_CMUL_LAT-1-:TAG_W];
  assign lane_wb = sum_pipe[UST_ADD_LAT-1];
  assign lane_wb_tag = sum_tag_pipe[TAG_W*UST_ADD_LAT-1-:TAG_W];

  // a sum read back in the cycle it is written comes from the adder output
  wire lane_sum_hit = lane_wb && (lane_wb_tag == lane_read_tag);

  // Every real multiplier has operand registers of its own, because a shared register fed the
  // first stages of two multipliers and was the slowest start point of the unit. The operands of
  // the cross products are zeroed between issues. Each multiplier also takes a second copy of
  // both fractions for its cross partial products, so that a register bit feeds one partial
  // product rather than two. The copies hold equal values, and synthesis merges equal registers
  // unless they carry keep.
  wire [W-1:0] lane_a_real = lane_a[W-1:0];
  wire [W-1:0] lane_a_imag = lane_a[CW-1:W];
  wire [W-1:0] lane_b_real = lane_b[W-1:0];
  wire [W-1:0] lane_b_imag_conj = {~lane_b[CW-1], lane_b[CW-2:W]};
  wire [W-1:0] lane_ri_a = lane_issue ? lane_a_real : {W{1'b0}};
  wire [W-1:0] lane_ri_b = lane_issue ? lane_b_imag_conj : {W{1'b0}};
  wire [W-1:0] lane_ir_a = lane_issue ? lane_a_imag : {W{1'b0}};
  wire [W-1:0] lane_ir_b = lane_issue ? lane_b_real : {W{1'b0}};

  ust_fp_mul_split u_mul_rr (
      .clk(clk),
      .a(mul_rr_a_s1),
      .a_cross(mul_rr_a_cross_s1),
      .b(mul_rr_b_s1),
      .b_cross(mul_rr_b_cross_s1),
      .y(mul_rr)
  );

  ust_fp_mul_split u_mul_ii (
      .clk(clk),
      .a(mul_ii_a_s1),
      .a_cross(mul_ii_a_cross_s1),
      .b(mul_ii_b_s1),
      .b_cross(mul_ii_b_cross_s1),
      .y(mul_ii)
  );

  ust_fp_mul_split u_mul_ri (
      .clk(clk),
      .a(mul_ri_a_s1),
      .a_cross(mul_ri_a_cross_s1),
      .b(mul_ri_b_s1),
      .b_cross(mul_ri_b_cross_s1),
      .y(mul_ri)
  );

  ust_fp_mul_split u_mul_ir (
      .clk(clk),
      .a(mul_ir_a_s1),
      .a_cross(mul_ir_a_cross_s1),
      .b(mul_ir_b_s1),
      .b_cross(mul_ir_b_cross_s1),
      .y(mul_ir)
  );

  ust_fp_add u_add_real (
      .clk(clk),
      .a  (mul_rr),
      .b  ({~mul_ii[W-1], mul_ii[W-2:0]}),
      .y  (mul_y[W-1:0])
  );

  ust_fp_add u_add_imag (
      .clk(clk),
      .a  (mul_ri),
      .b  (mul_ir),
      .y  (mul_y[CW-1:W])
  );

  ust_cadd u_cadd (
      .clk(clk),
      .a  (sum_a_s1),
      .b  (sum_b_s1),
      .y  (lane_wb_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_vld_s1 <= 1'b0;
      mul_pipe   <= {UST_CMUL_LAT{1'b0}};
      sum_vld_s1 <= 1'b0;
      sum_pipe   <= {UST_ADD_LAT{1'b0}};
    end else begin
      mul_vld_s1 <= lane_issue;
      mul_pipe   <= {mul_pipe[UST_CMUL_LAT-2:0], mul_vld_s1};
      sum_vld_s1 <= lane_read;
      sum_pipe   <= {sum_pipe[UST_ADD_LAT-2:0], sum_vld_s1};
    end
  end

  always @(posedge clk) begin
    mul_rr_a_s1 <= lane_a_real;
    mul_rr_b_s1 <= lane_b_real;
    mul_ii_a_s1 <= lane_a_imag;
    mul_ii_b_s1 <= lane_b_imag_conj;
    mul_ri_a_s1 <= lane_ri_a;
    mul_ri_b_s1 <= lane_ri_b;
    mul_ir_a_s1 <= lane_ir_a;
    mul_ir_b_s1 <= lane_ir_b;
    mul_rr_a_cross_s1 <= lane_a_real[FW-1:0];
    mul_rr_b_cross_s1 <= lane_b_real[FW-1:0];
    mul_ii_a_cross_s1 <= lane_a_imag[FW-1:0];
    mul_ii_b_cross_s1 <= lane_b_imag_conj[FW-1:0];
    mul_ri_a_cross_s1 <= lane_ri_a[FW-1:0];
    mul_ri_b_cross_s1 <= lane_ri_b[FW-1:0];
    mul_ir_a_cross_s1 <= lane_ir_a[FW-1:0];
    mul_ir_b_cross_s1 <= lane_ir_b[FW-1:0];
    mul_tag_s1 <= lane_tag;
    mul_tag_pipe <= {mul_tag_pipe[TAG_W*(UST_CMUL_LAT-1)-1:0], mul_tag_s1};
    sum_a_s1 <= lane_sum_hit ? lane_wb_data : lane_acc;
    sum_b_s1 <= mul_y;
    sum_tag_s1 <= lane_read_tag;
    sum_tag_pipe <= {sum_tag_pipe[TAG_W*(UST_ADD_LAT-1)-1:0], sum_tag_s1};
  end

endmodule
