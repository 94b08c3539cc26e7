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
  output reg [UST_WIDE_W-1:0] mac_pw_sum;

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

  // |v|^2 per lane
  wire [UST_WIDE_W*UST_LANES-1:0] pw_mag;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_mag
      wire [UST_WIDE_W-1:0] pw_re2;
      wire [UST_WIDE_W-1:0] pw_im2;

      ust_fp_mul u_mul_re (
          .clk(clk),
          .a  (pw_val_s1[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .b  (pw_val_s1[lane*UST_CWIDE_W+:UST_WIDE_W]),
          .y  (pw_re2)
      );

      ust_fp_mul u_mul_im (
          .clk(clk),
          .a  (pw_val_s1[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .b  (pw_val_s1[lane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W]),
          .y  (pw_im2)
      );

      ust_fp_add u_add (
          .clk(clk),
          .a  (pw_re2),
          .b  (pw_im2),
          .y  (pw_mag[lane*UST_WIDE_W+:UST_WIDE_W])
      );
    end
  endgenerate

  // pairwise tree over the lanes, level 0 is the lane values
  wire [UST_WIDE_W*UST_LANES-1:0] pw_tree[0:LEVELS];
  assign pw_tree[0] = pw_mag;
  genvar level;
  genvar node;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < (UST_LANES >> (level + 1)); node = node + 1) begin : g_node
        ust_fp_add u_add (
            .clk(clk),
            .a  (pw_tree[level][(2*node)*UST_WIDE_W+:UST_WIDE_W]),
            .b  (pw_tree[level][(2*node+1)*UST_WIDE_W+:UST_WIDE_W]),
            .y  (pw_tree[level+1][node*UST_WIDE_W+:UST_WIDE_W])
        );
      end
      if ((UST_LANES >> (level + 1)) < UST_LANES) begin : g_pad
        assign pw_tree[level+1][UST_WIDE_W*UST_LANES-1:UST_WIDE_W*(UST_LANES>>(level+1))] = {
          (UST_WIDE_W * (UST_LANES - (UST_LANES >> (level + 1)))) {1'b0}
        };
      end
    end
  endgenerate
  wire [UST_WIDE_W-1:0] pw_tree_out = pw_tree[LEVELS][UST_WIDE_W-1:0];

  // marks the cycles whose tree output carries a write
  reg [DEPTH-1:0] pw_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pw_live <= {DEPTH{1'b0}};
    else pw_live <= {pw_live[DEPTH-2:0], mac_pw_en && mac_memw_req};
  end
  wire pw_tree_valid = pw_live[DEPTH-1];

  // Four partial sums circulate through one adder, then ((p0 + p1) + p2) + p3 closes the sum.
  reg [2:0] pw_state;
  reg [CNT_W-1:0] pw_count;
  reg [UST_WIDE_W-1:0] pw_part[0:PHASES-1];
  reg [UST_WIDE_W-1:0] pw_acc_a;
  reg [UST_WIDE_W-1:0] pw_acc_b;
  wire [UST_WIDE_W-1:0] pw_acc_y;

  ust_fp_add u_acc (
      .clk(clk),
      .a  (pw_acc_a),
      .b  (pw_acc_b),
      .y  (pw_acc_y)
  );

  always @(*) begin
    pw_acc_a = pw_acc_y;
    pw_acc_b = pw_tree_valid ? pw_tree_out : UST_WIDE_ZERO;
    if (pw_state == ST_RUN && pw_count != {CNT_W{1'b0}}) pw_acc_a = UST_WIDE_ZERO;
    if (pw_state == ST_SUM) begin
      pw_acc_a = (pw_count == {CNT_W{1'b0}}) ? pw_part[0] : pw_acc_y;
      pw_acc_b = (pw_count == {CNT_W{1'b0}}) ? pw_part[1] : (pw_count == UST_ADD_LAT) ? pw_part[2] : pw_part[3];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_state <= ST_IDLE;
      pw_count <= {CNT_W{1'b0}};
      mac_pw_done <= 1'b0;
      mac_pw_sum <= UST_WIDE_ZERO;
    end else begin
      mac_pw_done <= 1'b0;
      case (pw_state)
        ST_IDLE: begin
          if (mac_pw_init) begin
            pw_state <= ST_RUN;
            pw_count <= PHASES[CNT_W-1:0];
          end
        end

        ST_RUN: begin
          if (pw_count != {CNT_W{1'b0}}) pw_count <= pw_count - 1'b1;
          else if (mac_pw_flush && pw_live == {DEPTH{1'b0}}) begin
            pw_state <= ST_FLUSH;
            pw_count <= UST_ADD_LAT[CNT_W-1:0] - 1'b1;
          end
        end

        ST_FLUSH: begin
          pw_count <= pw_count - 1'b1;
          if (pw_count == {CNT_W{1'b0}}) begin
            pw_state <= ST_GATHER;
            pw_count <= PHASES[CNT_W-1:0] - 1'b1;
          end
        end

        ST_GATHER: begin
          pw_count <= pw_count - 1'b1;
          if (pw_count == {CNT_W{1'b0}}) begin
            pw_state <= ST_SUM;
            pw_count <= {CNT_W{1'b0}};
          end
        end

        default: begin
          pw_count <= pw_count + 1'b1;
          if (pw_count == 3 * UST_ADD_LAT) begin
            pw_state <= ST_IDLE;
            mac_pw_done <= 1'b1;
            mac_pw_sum <= pw_acc_y;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (pw_state == ST_GATHER) pw_part[PHASES-1-pw_count[1:0]] <= pw_acc_y;
  end

endmodule
