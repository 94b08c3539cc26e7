module ust_chol_acc (
    clk,
    rst_n,
    acc_clear,
    acc_in_valid,
    acc_in,
    acc_flush,
    acc_done,
    acc_sum
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PHASE_W = $clog2(UST_ADD_LAT);
  localparam FLUSH_W = 4;
  localparam [PHASE_W-1:0] PHASES_LEFT = {PHASE_W{1'b1}};
  localparam [FLUSH_W-1:0] FLUSH_HOLD_2 = 1;
  localparam [FLUSH_W-1:0] FLUSH_HOLD_01 = 4;
  localparam [FLUSH_W-1:0] FLUSH_LAST = 10;

  input clk;
  input rst_n;
  input acc_clear;
  input acc_in_valid;
  input [UST_XWIDE_W-1:0] acc_in;
  input acc_flush;
  output acc_done;
  output [UST_XWIDE_W-1:0] acc_sum;

  reg acc_zeroing;
  reg [PHASE_W-1:0] acc_zero_left;
  reg acc_flushing;
  reg [FLUSH_W-1:0] acc_flush_step;
  reg acc_done;
  reg [UST_XWIDE_W-1:0] acc_sum;
  reg [UST_XWIDE_W-1:0] acc_hold;
  reg [UST_XWIDE_W-1:0] acc_add_a;
  reg [UST_XWIDE_W-1:0] acc_add_b;
  wire [UST_XWIDE_W-1:0] acc_add_y;

  // The four partial sums circulate through the adder, one per phase, so a new
  // term can enter every cycle. The flush folds them as (p0 + p1) + (p2 + p3).
  always @(*) begin
    acc_add_a = acc_in_valid ? acc_in : {UST_XWIDE_W{1'b0}};
    acc_add_b = acc_zeroing ? {UST_XWIDE_W{1'b0}} : acc_add_y;
    if (acc_flushing) begin
      acc_add_a = acc_hold;
      acc_add_b = acc_add_y;
    end
  end

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_add (
      .clk(clk),
      .a  (acc_add_a),
      .b  (acc_add_b),
      .y  (acc_add_y)
  );

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_zeroing <= 1'b0;
      acc_zero_left <= {PHASE_W{1'b0}};
      acc_flushing <= 1'b0;
      acc_flush_step <= {FLUSH_W{1'b0}};
      acc_done <= 1'b0;
    end else begin
      if (acc_clear) begin
        acc_zeroing <= 1'b1;
        acc_zero_left <= PHASES_LEFT;
        acc_done <= 1'b0;
      end else if (acc_zeroing) begin
        acc_zero_left <= acc_zero_left - 1'b1;
        if (acc_zero_left == {PHASE_W{1'b0}}) begin
          acc_zeroing <= 1'b0;
        end
      end

      if (acc_flush) begin
        acc_flushing   <= 1'b1;
        acc_flush_step <= {FLUSH_W{1'b0}};
      end else if (acc_flushing) begin
        acc_flush_step <= acc_flush_step + 1'b1;
        if (acc_flush_step == FLUSH_LAST) begin
          acc_flushing <= 1'b0;
          acc_done <= 1'b1;
        end
      end
    end
  end

  // flush data
  always @(posedge clk) begin
    if (acc_flush || (acc_flushing && (acc_flush_step == FLUSH_HOLD_2 ||
                                       acc_flush_step == FLUSH_HOLD_01))) begin
      acc_hold <= acc_add_y;
    end
    if (acc_flushing && acc_flush_step == FLUSH_LAST) begin
      acc_sum <= acc_add_y;
    end
  end

endmodule
