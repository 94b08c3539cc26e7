module ust_jrot_lane (
    clk,
    lane_p_cmul,
    lane_p_cmul_cross,
    lane_p_mul,
    lane_q_cmul,
    lane_q_cmul_cross,
    lane_q_mul,
    lane_cp_real,
    lane_cp_imag,
    lane_cq_real,
    lane_cq_imag,
    lane_s_sq,
    lane_s_sq_cross,
    lane_s_sp,
    lane_s_sp_cross,
    lane_p_out,
    lane_q_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DELAY = UST_JCMUL_LAT - UST_JMUL_LAT;

  input clk;
  input [UST_CWIDE_W-1:0] lane_p_cmul;
  input [UST_CWIDE_W-1:0] lane_p_cmul_cross;
  input [UST_CWIDE_W-1:0] lane_p_mul;
  input [UST_CWIDE_W-1:0] lane_q_cmul;
  input [UST_CWIDE_W-1:0] lane_q_cmul_cross;
  input [UST_CWIDE_W-1:0] lane_q_mul;
  input [UST_WIDE_W-1:0] lane_cp_real;
  input [UST_WIDE_W-1:0] lane_cp_imag;
  input [UST_WIDE_W-1:0] lane_cq_real;
  input [UST_WIDE_W-1:0] lane_cq_imag;
  input [UST_CWIDE_W-1:0] lane_s_sq;
  input [UST_CWIDE_W-1:0] lane_s_sq_cross;
  input [UST_CWIDE_W-1:0] lane_s_sp;
  input [UST_CWIDE_W-1:0] lane_s_sp_cross;
  output [UST_CWIDE_W-1:0] lane_p_out;
  output [UST_CWIDE_W-1:0] lane_q_out;

  // conj(s) q and s p
  wire [UST_CWIDE_W-1:0] lane_sq;
  wire [UST_CWIDE_W-1:0] lane_sp;

  ust_jrot_cmul u_cmul_sq (
      .clk(clk),
      .a(lane_q_cmul),
      .a_cross(lane_q_cmul_cross),
      .b(lane_s_sq),
      .b_cross(lane_s_sq_cross),
      .conj_b(1'b1),
      .y(lane_sq)
  );

  ust_jrot_cmul u_cmul_sp (
      .clk(clk),
      .a(lane_p_cmul),
      .a_cross(lane_p_cmul_cross),
      .b(lane_s_sp),
      .b_cross(lane_s_sp_cross),
      .conj_b(1'b0),
      .y(lane_sp)
  );

  // c p and c q
  wire [UST_CWIDE_W-1:0] lane_cp_p;
  wire [UST_CWIDE_W-1:0] lane_cq_q;

  ust_jev_mul u_mul_p_real (
      .clk(clk),
      .a  (lane_cp_real),
      .b  (lane_p_mul[UST_WIDE_W-1:0]),
      .y  (lane_cp_p[UST_WIDE_W-1:0])
  );

  ust_jev_mul u_mul_p_imag (
      .clk(clk),
      .a  (lane_cp_imag),
      .b  (lane_p_mul[UST_CWIDE_W-1:UST_WIDE_W]),
      .y  (lane_cp_p[UST_CWIDE_W-1:UST_WIDE_W])
  );

  ust_jev_mul u_mul_q_real (
      .clk(clk),
      .a  (lane_cq_real),
      .b  (lane_q_mul[UST_WIDE_W-1:0]),
      .y  (lane_cq_q[UST_WIDE_W-1:0])
  );

  ust_jev_mul u_mul_q_imag (
      .clk(clk),
      .a  (lane_cq_imag),
      .b  (lane_q_mul[UST_CWIDE_W-1:UST_WIDE_W]),
      .y  (lane_cq_q[UST_CWIDE_W-1:UST_WIDE_W])
  );

  // real products wait for the complex ones
  reg [UST_CWIDE_W-1:0] lane_cp_p_dly[0:DELAY-1];
  reg [UST_CWIDE_W-1:0] lane_cq_q_dly[0:DELAY-1];
  integer stage;

  always @(posedge clk) begin
    lane_cp_p_dly[0] <= lane_cp_p;
    lane_cq_q_dly[0] <= lane_cq_q;
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      lane_cp_p_dly[stage] <= lane_cp_p_dly[stage-1];
      lane_cq_q_dly[stage] <= lane_cq_q_dly[stage-1];
    end
  end

  wire [UST_CWIDE_W-1:0] lane_a = lane_cp_p_dly[DELAY-1];
  wire [UST_CWIDE_W-1:0] lane_d = lane_cq_q_dly[DELAY-1];

  // p' = c p - conj(s) q
  ust_fp_add u_add_p_real (
      .clk(clk),
      .a  (lane_a[UST_WIDE_W-1:0]),
      .b  ({~lane_sq[UST_WIDE_W-1], lane_sq[UST_WIDE_W-2:0]}),
      .y  (lane_p_out[UST_WIDE_W-1:0])
  );

  ust_fp_add u_add_p_imag (
      .clk(clk),
      .a  (lane_a[UST_CWIDE_W-1:UST_WIDE_W]),
      .b  ({~lane_sq[UST_CWIDE_W-1], lane_sq[UST_CWIDE_W-2:UST_WIDE_W]}),
      .y  (lane_p_out[UST_CWIDE_W-1:UST_WIDE_W])
  );

  // q' = s p + c q
  ust_fp_add u_add_q_real (
      .clk(clk),
      .a  (lane_sp[UST_WIDE_W-1:0]),
      .b  (lane_d[UST_WIDE_W-1:0]),
      .y  (lane_q_out[UST_WIDE_W-1:0])
  );

  ust_fp_add u_add_q_imag (
      .clk(clk),
      .a  (lane_sp[UST_CWIDE_W-1:UST_WIDE_W]),
      .b  (lane_d[UST_CWIDE_W-1:UST_WIDE_W]),
      .y  (lane_q_out[UST_CWIDE_W-1:UST_WIDE_W])
  );

endmodule
