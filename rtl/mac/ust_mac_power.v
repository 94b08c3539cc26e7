module ust_mac_power (
    clk,
    rst_n,
    mac_pw_init,
    mac_pw_en,
    mac_pw_flush,
    mac_memw_req,
    mac_memw_mask,
    mac_memw_wdata,
    mac_pw_done,
    mac_pw_sum
);

  // the shared definitions are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VEC_W = UST_CWIDE_W * UST_LANES;
  localparam LEVELS = (UST_LANES > 16) ? 5 : (UST_LANES > 8) ? 4 : 3;
  localparam DEPTH = 1 + UST_MUL_LAT + UST_ADD_LAT + UST_ADD_LAT * LEVELS;
  localparam PHASES = 4;
  localparam CNT_W = 5;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_FLUSH = 3'd2;
  localparam [2:0] ST_GATHER = 3'd3;
  localparam [2:0] ST_SUM = 3'd4;

  input clk;
  input rst_n;
  input mac_pw_init;
  input mac_pw_en;
  input mac_pw_flush;
  input mac_memw_req;
  input [UST_LANES-1:0] mac_memw_mask;
  input [VEC_W-1:0] mac_memw_wdata;
  output reg mac_pw_done;
  output reg [UST_XWIDE_W-1:0] mac_pw_sum;

  // values as the memory stores them, zero on lanes not written
  reg [VEC_W-1:0] pw_val_s1;
  genvar lane;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_val
      wire [UST_FP24_W-1:0] pw_re_fp24;
      wire [UST_FP24_W-1:0] pw_im_fp24;
      wire [UST_WIDE_W-1:0] pw_re;
      wire [UST_WIDE_W-1:0] pw_im;
      wire pw_take = mac_memw_req && mac_memw_mask[lane];

      ust_fp_narrow u_narrow_re (
          .a(mac_memw_wdata[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .y(pw_re_fp24)
      );

      ust_fp_narrow u_narrow_im (
          .a(mac_memw_wdata[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .y(pw_im_fp24)
      );

      ust_fp_widen u_widen_re (
          .a(pw_re_fp24),
          .y(pw_re)
      );

      ust_fp_widen u_widen_im (
          .a(pw_im_fp24),
          .y(pw_im)
      );

      always @(posedge clk) begin
        pw_val_s1[lane*UST_CWIDE_W+:UST_CWIDE_W] <= pw_take ? {pw_im, pw_re} : {UST_CWIDE_W{1'b0}};
      end
    end
  endgenerate

  // |v|^2 per lane, squares and sums at the extended exponent range
  wire [UST_XWIDE_W*UST_LANES-1:0] pw_mag;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_mag
      wire [UST_XWIDE_W-1:0] pw_re2;
      wire [UST_XWIDE_W-1:0] pw_im2;

      ust_fp_mul #(
          .OUT_EXP_W(UST_XEXP_W)
      ) u_mul_re (
          .clk(clk),
          .a  (pw_val_s1[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .b  (pw_val_s1[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .y  (pw_re2)
      );

      ust_fp_mul #(
          .OUT_EXP_W(UST_XEXP_W)
      ) u_mul_im (
          .clk(clk),
          .a  (pw_val_s1[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .b  (pw_val_s1[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .y  (pw_im2)
      );

      ust_fp_add #(
          .EXP_W(UST_XEXP_W)
      ) u_add (
          .clk(clk),
          .a  (pw_re2),
          .b  (pw_im2),
          .y  (pw_mag[lane*UST_XWIDE_W+:UST_XWIDE_W])
      );
    end
  endgenerate

  // pairwise tree over the lanes, level 0 is the lane values
  wire [UST_XWIDE_W*UST_LANES-1:0] pw_tree[0:LEVELS];
  assign pw_tree[0] = pw_mag;
  genvar level;
  genvar node;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < (UST_LANES >> (level + 1)); node = node + 1) begin : g_node
        ust_fp_add #(
            .EXP_W(UST_XEXP_W)
        ) u_add (
            .clk(clk),
            .a  (pw_tree[level][(2*node)*UST_XWIDE_W+:UST_XWIDE_W]),
            .b  (pw_tree[level][(2*node+1)*UST_XWIDE_W+:UST_XWIDE_W]),
            .y  (pw_tree[level+1][node*UST_XWIDE_W+:UST_XWIDE_W])
        );
      end
      if ((UST_LANES >> (level + 1)) < UST_LANES) begin : g_pad
        assign pw_tree[level+1][UST_XWIDE_W*UST_LANES-1:UST_XWIDE_W*(UST_LANES>>(level+1))] = {
          (UST_XWIDE_W * (UST_LANES - (UST_LANES >> (level + 1)))) {1'b0}
        };
      end
    end
  endgenerate
  wire [UST_XWIDE_W-1:0] pw_tree_out = pw_tree[LEVELS][UST_XWIDE_W-1:0];

  // marks the cycles whose tree output carries a write
  reg [DEPTH-1:0] pw_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pw_live <= {DEPTH{1'b0}};
    else pw_live <= {pw_live[DEPTH-2:0], mac_pw_en && mac_memw_req};
  end

  // Four partial sums circulate through one adder, then ((p0 + p1) + p2) + p3 closes the sum.
  reg [2:0] pw_state;
  reg [CNT_W-1:0] pw_count;
  reg [2:0] pw_state_next;
  reg [CNT_W-1:0] pw_count_next;
  reg [UST_XWIDE_W-1:0] pw_part[0:PHASES-1];
  wire [UST_XWIDE_W-1:0] pw_acc_a;
  wire [UST_XWIDE_W-1:0] pw_acc_b;
  wire [UST_XWIDE_W-1:0] pw_acc_y;

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_acc (
      .clk(clk),
      .a  (pw_acc_a),
      .b  (pw_acc_b),
      .y  (pw_acc_y)
  );

  always @(*) begin
    pw_state_next = pw_state;
    pw_count_next = pw_count;
    case (pw_state)
      ST_IDLE: begin
        if (mac_pw_init) begin
          pw_state_next = ST_RUN;
          pw_count_next = PHASES[CNT_W-1:0];
        end
      end

      ST_RUN: begin
        if (pw_count != {CNT_W{1'b0}}) pw_count_next = pw_count - 1'b1;
        else if (mac_pw_flush && pw_live == {DEPTH{1'b0}}) begin
          pw_state_next = ST_FLUSH;
          pw_count_next = UST_ADD_LAT[CNT_W-1:0] - 1'b1;
        end
      end

      ST_FLUSH: begin
        pw_count_next = pw_count - 1'b1;
        if (pw_count == {CNT_W{1'b0}}) begin
          pw_state_next = ST_GATHER;
          pw_count_next = PHASES[CNT_W-1:0] - 1'b1;
        end
      end

      ST_GATHER: begin
        pw_count_next = pw_count - 1'b1;
        if (pw_count == {CNT_W{1'b0}}) begin
          pw_state_next = ST_SUM;
          pw_count_next = {CNT_W{1'b0}};
        end
      end

      default: begin
        pw_count_next = pw_count + 1'b1;
        if (pw_count == 3 * UST_ADD_LAT) pw_state_next = ST_IDLE;
      end
    endcase
  end

  // The adder's operand selects are decoded a cycle ahead from the next state and count, one-hot,
  // so that only an AND-OR sits in front of the adder. Neither bit of a side set gives zero.
  wire pw_sum_next = (pw_state_next == ST_SUM);
  reg pw_a_acc;
  reg pw_a_part0;
  reg pw_b_tree;
  reg pw_b_part1;
  reg pw_b_part2;
  reg pw_b_part3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_a_acc <= 1'b1;
      pw_a_part0 <= 1'b0;
      pw_b_tree <= 1'b0;
      pw_b_part1 <= 1'b0;
      pw_b_part2 <= 1'b0;
      pw_b_part3 <= 1'b0;
    end else begin
      pw_a_acc <= !(pw_sum_next && pw_count_next == {CNT_W{1'b0}}) &&
          !(pw_state_next == ST_RUN && pw_count_next != {CNT_W{1'b0}});
      pw_a_part0 <= pw_sum_next && pw_count_next == {CNT_W{1'b0}};
      pw_b_tree <= !pw_sum_next && pw_live[DEPTH-2];
      pw_b_part1 <= pw_sum_next && pw_count_next == {CNT_W{1'b0}};
      pw_b_part2 <= pw_sum_next && pw_count_next == UST_ADD_LAT;
      pw_b_part3 <= pw_sum_next && pw_count_next != {CNT_W{1'b0}} && pw_count_next != UST_ADD_LAT;
    end
  end

  assign pw_acc_a = ({UST_XWIDE_W{pw_a_acc}} & pw_acc_y) | ({UST_XWIDE_W{pw_a_part0}} & pw_part[0]);
  assign pw_acc_b = ({UST_XWIDE_W{pw_b_tree}} & pw_tree_out) |
      ({UST_XWIDE_W{pw_b_part1}} & pw_part[1]) | ({UST_XWIDE_W{pw_b_part2}} & pw_part[2]) |
      ({UST_XWIDE_W{pw_b_part3}} & pw_part[3]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_state <= ST_IDLE;
      pw_count <= {CNT_W{1'b0}};
      mac_pw_done <= 1'b0;
      mac_pw_sum <= {UST_XWIDE_W{1'b0}};
    end else begin
      pw_state <= pw_state_next;
      pw_count <= pw_count_next;
      mac_pw_done <= (pw_state == ST_SUM) && (pw_count == 3 * UST_ADD_LAT);
      if ((pw_state == ST_SUM) && (pw_count == 3 * UST_ADD_LAT)) mac_pw_sum <= pw_acc_y;
    end
  end

  always @(posedge clk) begin
    if (pw_state == ST_GATHER) pw_part[PHASES-1-pw_count[1:0]] <= pw_acc_y;
  end

endmodule
