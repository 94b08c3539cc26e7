module ust_jdma_from_bf_formal (
    clk,
    mant,
    exp
);
  input clk;
  input [15:0] mant;
  input [7:0] exp;

  reg past_valid = 1'b0;
  reg [15:0] mant_q;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    mant_q <= mant;
  end

  wire sign;
  wire [23:0] y;
  wire [23:0] y_ref;

  ust_jdma_from_bf dut (
      .clk (clk),
      .mant(mant),
      .exp (exp),
      .sign(sign),
      .y   (y)
  );

  // reference: the library converter on the mantissa of the cycle before
  ust_bf_to_fp u_ref (
      .mant(mant_q),
      .exp (exp),
      .y   (y_ref)
  );

  always @(posedge clk) begin
    if (past_valid) begin
      a_y : assert (y == y_ref);
      a_sign : assert (sign == mant_q[15]);
    end
  end

endmodule
