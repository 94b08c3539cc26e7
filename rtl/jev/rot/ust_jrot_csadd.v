module ust_jrot_csadd (
    csadd_a,
    csadd_b,
    csadd_y
);

  parameter WIDTH = 58;

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;

  input [WIDTH-1:0] csadd_a;
  input [WIDTH-1:0] csadd_b;
  output [WIDTH-1:0] csadd_y;

  // The high half is added for both carries while the low half settles, so the add takes about
  // the time of a half-width carry chain. The sum with a carry in is formed on operands widened
  // by a set bit, to keep synthesis from building it as an increment of the other sum.
  wire [LOW_W:0] csadd_low = {1'b0, csadd_a[LOW_W-1:0]} + {1'b0, csadd_b[LOW_W-1:0]};
  wire [HIGH_W-1:0] csadd_high0 = csadd_a[WIDTH-1:LOW_W] + csadd_b[WIDTH-1:LOW_W];
  // bit 0 of the widened sum is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W:0] csadd_high1 = {csadd_a[WIDTH-1:LOW_W], 1'b1} + {csadd_b[WIDTH-1:LOW_W], 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  assign csadd_y = {csadd_low[LOW_W] ? csadd_high1[HIGH_W:1] : csadd_high0, csadd_low[LOW_W-1:0]};

endmodule
