module ust_fp_mul_split_formal (
    clk,
    a,
    b
);
  `include "ust_fmt.vh"

  localparam LAT = 3;

  input clk;
  input [UST_WIDE_W-1:0] a;
  input [UST_WIDE_W-1:0] b;

  // cycles since start, held once the pipeline is full
  reg [1:0] filled = 2'd0;

  always @(posedge clk) begin
    if (filled != LAT) filled <= filled + 2'd1;
  end

  wire [UST_WIDE_W-1:0] y;
  wire [UST_WIDE_W-1:0] y_ref;

  ust_fp_mul_split dut (
      .clk(clk),
      .a(a),
      .a_cross(a[UST_WIDE_FRAC_W-1:0]),
      .b(b),
      .b_cross(b[UST_WIDE_FRAC_W-1:0]),
      .y(y)
  );

  ust_fp_mul u_ref (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (y_ref)
  );

  always @(posedge clk) begin
    if (filled == LAT) begin
      a_y : assert (y == y_ref);
    end
  end

endmodule
