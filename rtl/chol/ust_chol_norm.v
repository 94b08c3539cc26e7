module ust_chol_norm (
    clk,
    rst_n,
    norm_clear,
    norm_rows,
    norm_d_valid,
    norm_d_data,
    norm_trace_valid,
    norm_trace_in,
    norm_y_start,
    norm_y_count,
    norm_y_row,
    norm_y_busy,
    norm_x_start,
    norm_x_count,
    norm_x_row,
    norm_x_busy,
    norm_done,
    norm_dnorm,
    norm_ynorm,
    norm_xnorm,
    norm_trace
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = UST_LAYER_W + 1;
  localparam BEAT_LANES = 4;
  localparam BEAT_W = BEAT_LANES * UST_CWIDE_W;
  localparam ROW_W = UST_L_MAX * UST_CWIDE_W;
  localparam BEATS = UST_L_MAX / BEAT_LANES;
  localparam BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam DEPTH = UST_MUL_LAT + 3 * UST_ADD_LAT;
  localparam COUNT_W = 5;
  localparam TAG_W = 2;
  localparam [TAG_W-1:0] TAG_D = 2'd0;
  localparam [TAG_W-1:0] TAG_Y = 2'd1;
  localparam [TAG_W-1:0] TAG_X = 2'd2;
  localparam D_LANES = 2;
  localparam [IDX_W-1:0] BEAT_STEP = BEAT_LANES;
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_SETTLED = 5;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_XEXP_W-1:0] XEXP_SHIFT = UST_XEXP_BIAS - UST_EXP_BIAS;

  input clk;
  input rst_n;
  input norm_clear;
  input [IDX_W-1:0] norm_rows;
  input norm_d_valid;
  input [D_LANES*UST_CWIDE_W-1:0] norm_d_data;
  input norm_trace_valid;
  input [UST_WIDE_W-1:0] norm_trace_in;
  input norm_y_start;
  input [IDX_W-1:0] norm_y_count;
  input [ROW_W-1:0] norm_y_row;
  output norm_y_busy;
  input norm_x_start;
  input [IDX_W-1:0] norm_x_count;
  input [ROW_W-1:0] norm_x_row;
  output norm_x_busy;
  output norm_done;
  output [UST_XWIDE_W-1:0] norm_dnorm;
  output [UST_XWIDE_W-1:0] norm_ynorm;
  output [UST_XWIDE_W-1:0] norm_xnorm;
  output [UST_XWIDE_W-1:0] norm_trace;

  genvar lane;

  // The diagonal of B is widened to the extended format in a register of its own, so that no
  // conversion sits in front of the trace adder. Its rows are counted as they leave it.
  reg norm_trace_valid_s1;
  reg [UST_XWIDE_W-1:0] norm_trace_s1;
  wire [UST_EXP_W-1:0] norm_trace_exp = norm_trace_in[SIGN_BIT-1:EXP_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_trace_valid_s1 <= 1'b0;
    end else begin
      norm_trace_valid_s1 <= norm_trace_valid;
    end
  end

  always @(posedge clk) begin
    if (norm_trace_exp == {UST_EXP_W{1'b0}}) begin
      norm_trace_s1 <= {UST_XWIDE_W{1'b0}};
    end else if (norm_trace_exp == EXP_SAT) begin
      norm_trace_s1 <= {norm_trace_in[SIGN_BIT], {UST_XEXP_W{1'b1}}, {UST_WIDE_FRAC_W{1'b0}}};
    end else begin
      norm_trace_s1 <= {
        norm_trace_in[SIGN_BIT], {2'b00, norm_trace_exp} + XEXP_SHIFT, norm_trace_in[EXP_LSB-1:0]
      };
    end
  end

  // row serializers
  reg norm_y_busy;
  reg [BEAT_IDX_W-1:0] norm_y_beat;
  reg [IDX_W-1:0] norm_y_lanes;
  reg norm_x_busy;
  reg [BEAT_IDX_W-1:0] norm_x_beat;
  reg [IDX_W-1:0] norm_x_lanes;
  reg [IDX_W-1:0] norm_d_rows;
  reg [IDX_W-1:0] norm_y_rows;
  reg [IDX_W-1:0] norm_x_rows;
  reg [IDX_W-1:0] norm_t_rows;

  wire norm_y_take = norm_y_busy && !norm_d_valid;
  wire norm_x_take = norm_x_busy && !norm_d_valid && !norm_y_busy;
  wire [IDX_W-1:0] norm_y_first = {{(IDX_W - BEAT_IDX_W - 2) {1'b0}}, norm_y_beat, 2'b00};
  wire [IDX_W-1:0] norm_x_first = {{(IDX_W - BEAT_IDX_W - 2) {1'b0}}, norm_x_beat, 2'b00};
  wire norm_y_last = (norm_y_first + BEAT_STEP >= norm_y_lanes);
  wire norm_x_last = (norm_x_first + BEAT_STEP >= norm_x_lanes);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_y_busy  <= 1'b0;
      norm_y_beat  <= {BEAT_IDX_W{1'b0}};
      norm_y_lanes <= {IDX_W{1'b0}};
      norm_x_busy  <= 1'b0;
      norm_x_beat  <= {BEAT_IDX_W{1'b0}};
      norm_x_lanes <= {IDX_W{1'b0}};
      norm_d_rows  <= {IDX_W{1'b0}};
      norm_y_rows  <= {IDX_W{1'b0}};
      norm_x_rows  <= {IDX_W{1'b0}};
      norm_t_rows  <= {IDX_W{1'b0}};
    end else if (norm_clear) begin
      norm_y_busy <= 1'b0;
      norm_x_busy <= 1'b0;
      norm_d_rows <= {IDX_W{1'b0}};
      norm_y_rows <= {IDX_W{1'b0}};
      norm_x_rows <= {IDX_W{1'b0}};
      norm_t_rows <= {IDX_W{1'b0}};
    end else begin
      if (norm_y_start) begin
        norm_y_busy  <= 1'b1;
        norm_y_beat  <= {BEAT_IDX_W{1'b0}};
        norm_y_lanes <= norm_y_count;
      end else if (norm_y_take) begin
        norm_y_beat <= norm_y_beat + 1'b1;
        if (norm_y_last) begin
          norm_y_busy <= 1'b0;
          norm_y_rows <= norm_y_rows + 1'b1;
        end
      end

      if (norm_x_start) begin
        norm_x_busy  <= 1'b1;
        norm_x_beat  <= {BEAT_IDX_W{1'b0}};
        norm_x_lanes <= norm_x_count;
      end else if (norm_x_take) begin
        norm_x_beat <= norm_x_beat + 1'b1;
        if (norm_x_last) begin
          norm_x_busy <= 1'b0;
          norm_x_rows <= norm_x_rows + 1'b1;
        end
      end

      if (norm_d_valid) begin
        norm_d_rows <= norm_d_rows + 1'b1;
      end
      if (norm_trace_valid_s1) begin
        norm_t_rows <= norm_t_rows + 1'b1;
      end
    end
  end

  // beat select, lanes past the row length are zero
  wire [BEAT_W-1:0] norm_y_slice = norm_y_row[norm_y_beat*BEAT_W+:BEAT_W];
  wire [BEAT_W-1:0] norm_x_slice = norm_x_row[norm_x_beat*BEAT_W+:BEAT_W];
  wire [BEAT_W-1:0] norm_y_beat_data;
  wire [BEAT_W-1:0] norm_x_beat_data;
  wire [BEAT_W-1:0] norm_d_beat_data = {{(BEAT_W - D_LANES * UST_CWIDE_W) {1'b0}}, norm_d_data};

  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_beat
      localparam [IDX_W-1:0] LANE = lane;
      wire norm_y_keep = (norm_y_first + LANE < norm_y_lanes);
      wire norm_x_keep = (norm_x_first + LANE < norm_x_lanes);
      assign norm_y_beat_data[lane*UST_CWIDE_W+:UST_CWIDE_W] =
          norm_y_keep ? norm_y_slice[lane*UST_CWIDE_W+:UST_CWIDE_W] : {UST_CWIDE_W{1'b0}};
      assign norm_x_beat_data[lane*UST_CWIDE_W+:UST_CWIDE_W] =
          norm_x_keep ? norm_x_slice[lane*UST_CWIDE_W+:UST_CWIDE_W] : {UST_CWIDE_W{1'b0}};
    end
  endgenerate

  wire norm_beat_valid = norm_d_valid || norm_y_busy || norm_x_busy;
  wire [TAG_W-1:0] norm_beat_tag = norm_d_valid ? TAG_D : (norm_y_busy ? TAG_Y : TAG_X);
  wire [BEAT_W-1:0] norm_beat = norm_d_valid ? norm_d_beat_data :
      (norm_y_busy ? norm_y_beat_data : norm_x_beat_data);

  reg [BEAT_W-1:0] norm_beat_s1;
  reg norm_beat_valid_s1;
  reg [TAG_W-1:0] norm_beat_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_beat_valid_s1 <= 1'b0;
      norm_beat_tag_s1   <= TAG_D;
    end else begin
      norm_beat_valid_s1 <= norm_beat_valid;
      norm_beat_tag_s1   <= norm_beat_tag;
    end
  end

  always @(posedge clk) begin
    norm_beat_s1 <= norm_beat;
  end

  // squares and sums at the extended exponent range
  wire [2*BEAT_LANES*UST_XWIDE_W-1:0] norm_square;

  generate
    for (lane = 0; lane < 2 * BEAT_LANES; lane = lane + 1) begin : g_square
      ust_fp_mul #(
          .OUT_EXP_W(UST_XEXP_W)
      ) u_square (
          .clk(clk),
          .a  (norm_beat_s1[lane*UST_WIDE_W+:UST_WIDE_W]),
          .b  (norm_beat_s1[lane*UST_WIDE_W+:UST_WIDE_W]),
          .y  (norm_square[lane*UST_XWIDE_W+:UST_XWIDE_W])
      );
    end
  endgenerate

  // magnitudes, then a two-level tree
  wire [BEAT_LANES*UST_XWIDE_W-1:0] norm_mag;
  wire [2*UST_XWIDE_W-1:0] norm_pair;
  wire [UST_XWIDE_W-1:0] norm_beat_sum;

  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_mag
      ust_fp_add #(
          .EXP_W(UST_XEXP_W)
      ) u_mag (
          .clk(clk),
          .a  (norm_square[2*lane*UST_XWIDE_W+:UST_XWIDE_W]),
          .b  (norm_square[(2*lane+1)*UST_XWIDE_W+:UST_XWIDE_W]),
          .y  (norm_mag[lane*UST_XWIDE_W+:UST_XWIDE_W])
      );
    end
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_pair
      ust_fp_add #(
          .EXP_W(UST_XEXP_W)
      ) u_pair (
          .clk(clk),
          .a  (norm_mag[2*lane*UST_XWIDE_W+:UST_XWIDE_W]),
          .b  (norm_mag[(2*lane+1)*UST_XWIDE_W+:UST_XWIDE_W]),
          .y  (norm_pair[lane*UST_XWIDE_W+:UST_XWIDE_W])
      );
    end
  endgenerate

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_beat_sum (
      .clk(clk),
      .a  (norm_pair[UST_XWIDE_W-1:0]),
      .b  (norm_pair[2*UST_XWIDE_W-1:UST_XWIDE_W]),
      .y  (norm_beat_sum)
  );

  // beat tags through the tree
  reg [DEPTH-1:0] norm_pipe_valid;
  reg [TAG_W-1:0] norm_pipe_tag[0:DEPTH-1];
  reg [COUNT_W-1:0] norm_inflight_d;
  reg [COUNT_W-1:0] norm_inflight_y;
  reg [COUNT_W-1:0] norm_inflight_x;
  integer stage;

  wire norm_out_valid = norm_pipe_valid[DEPTH-1];
  wire [TAG_W-1:0] norm_out_tag = norm_pipe_tag[DEPTH-1];
  wire norm_in_d = norm_beat_valid && (norm_beat_tag == TAG_D);
  wire norm_in_y = norm_beat_valid && (norm_beat_tag == TAG_Y);
  wire norm_in_x = norm_beat_valid && (norm_beat_tag == TAG_X);
  wire norm_out_d = norm_out_valid && (norm_out_tag == TAG_D);
  wire norm_out_y = norm_out_valid && (norm_out_tag == TAG_Y);
  wire norm_out_x = norm_out_valid && (norm_out_tag == TAG_X);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_pipe_valid <= {DEPTH{1'b0}};
      norm_inflight_d <= {COUNT_W{1'b0}};
      norm_inflight_y <= {COUNT_W{1'b0}};
      norm_inflight_x <= {COUNT_W{1'b0}};
    end else begin
      norm_pipe_valid <= {norm_pipe_valid[DEPTH-2:0], norm_beat_valid_s1};
      norm_inflight_d <= norm_inflight_d + {{(COUNT_W - 1) {1'b0}}, norm_in_d} -
          {{(COUNT_W - 1) {1'b0}}, norm_out_d};
      norm_inflight_y <= norm_inflight_y + {{(COUNT_W - 1) {1'b0}}, norm_in_y} -
          {{(COUNT_W - 1) {1'b0}}, norm_out_y};
      norm_inflight_x <= norm_inflight_x + {{(COUNT_W - 1) {1'b0}}, norm_in_x} -
          {{(COUNT_W - 1) {1'b0}}, norm_out_x};
    end
  end

  always @(posedge clk) begin
    norm_pipe_tag[0] <= norm_beat_tag_s1;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      norm_pipe_tag[stage] <= norm_pipe_tag[stage-1];
    end
  end

  // flush each sum once its stream has drained, never inside the adder's start-up window
  reg [AGE_W-1:0] norm_age;
  wire norm_settled = (norm_age == AGE_SETTLED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_age <= {AGE_W{1'b0}};
    end else if (norm_clear) begin
      norm_age <= {AGE_W{1'b0}};
    end else if (!norm_settled) begin
      norm_age <= norm_age + 1'b1;
    end
  end

  reg norm_flushed_d;
  reg norm_flushed_y;
  reg norm_flushed_x;
  reg norm_flushed_t;
  wire norm_flush_d = norm_settled && !norm_flushed_d && (norm_d_rows == norm_rows) && (norm_inflight_d == 0);
  wire norm_flush_y = norm_settled && !norm_flushed_y && (norm_y_rows == norm_rows) && (norm_inflight_y == 0);
  wire norm_flush_x = norm_settled && !norm_flushed_x && (norm_x_rows == norm_rows) && (norm_inflight_x == 0);
  wire norm_flush_t = norm_settled && !norm_flushed_t && (norm_t_rows == norm_rows);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_flushed_d <= 1'b1;
      norm_flushed_y <= 1'b1;
      norm_flushed_x <= 1'b1;
      norm_flushed_t <= 1'b1;
    end else if (norm_clear) begin
      norm_flushed_d <= 1'b0;
      norm_flushed_y <= 1'b0;
      norm_flushed_x <= 1'b0;
      norm_flushed_t <= 1'b0;
    end else begin
      norm_flushed_d <= norm_flushed_d || norm_flush_d;
      norm_flushed_y <= norm_flushed_y || norm_flush_y;
      norm_flushed_x <= norm_flushed_x || norm_flush_x;
      norm_flushed_t <= norm_flushed_t || norm_flush_t;
    end
  end

  // sums
  wire norm_done_d;
  wire norm_done_y;
  wire norm_done_x;
  wire norm_done_t;

  ust_chol_acc u_acc_d (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_clear   (norm_clear),
      .acc_in_valid(norm_out_d),
      .acc_in      (norm_beat_sum),
      .acc_flush   (norm_flush_d && !norm_clear),
      .acc_done    (norm_done_d),
      .acc_sum     (norm_dnorm)
  );

  ust_chol_acc u_acc_y (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_clear   (norm_clear),
      .acc_in_valid(norm_out_y),
      .acc_in      (norm_beat_sum),
      .acc_flush   (norm_flush_y && !norm_clear),
      .acc_done    (norm_done_y),
      .acc_sum     (norm_ynorm)
  );

  ust_chol_acc u_acc_x (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_clear   (norm_clear),
      .acc_in_valid(norm_out_x),
      .acc_in      (norm_beat_sum),
      .acc_flush   (norm_flush_x && !norm_clear),
      .acc_done    (norm_done_x),
      .acc_sum     (norm_xnorm)
  );

  ust_chol_acc u_acc_t (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_clear   (norm_clear),
      .acc_in_valid(norm_trace_valid_s1),
      .acc_in      (norm_trace_s1),
      .acc_flush   (norm_flush_t && !norm_clear),
      .acc_done    (norm_done_t),
      .acc_sum     (norm_trace)
  );

  assign norm_done = norm_done_d && norm_done_y && norm_done_x && norm_done_t;

endmodule
