module ust_jrot_gram (
    clk,
    rst_n,
    gram_in_valid,
    gram_in_half,
    gram_in_slice,
    gram_in_last,
    gram_in_two,
    gram_in_x,
    gram_in_y,
    gram_in_tag,
    gram_out_valid,
    gram_out_alpha,
    gram_out_beta,
    gram_out_gamma,
    gram_out_tag,
    gram_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TAG_W = 20;

  localparam LANES = UST_JEV_LANES;
  localparam TERMS = 2 * LANES;
  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;
  localparam DOT_LAT = 7;
  localparam COMB_LAT = 4;
  localparam QUANTS = 4;
  localparam Q_ALPHA = 0;
  localparam Q_BETA = 1;
  localparam Q_REAL = 2;
  localparam Q_IMAG = 3;

  input clk;
  input rst_n;
  input gram_in_valid;
  input gram_in_half;
  input gram_in_slice;
  input gram_in_last;
  input gram_in_two;
  input [LANES*UST_CWIDE_W-1:0] gram_in_x;
  input [LANES*UST_CWIDE_W-1:0] gram_in_y;
  input [TAG_W-1:0] gram_in_tag;
  output gram_out_valid;
  output [UST_WIDE_W-1:0] gram_out_alpha;
  output [UST_WIDE_W-1:0] gram_out_beta;
  output [UST_CWIDE_W-1:0] gram_out_gamma;
  output [TAG_W-1:0] gram_out_tag;
  output gram_busy;

  // Input register, with one copy of each operand for the norms and one for gamma, so that no
  // operand bit drives the multipliers of more than two dot products. Keep stops synthesis from
  // merging the copies.
  reg in_valid;
  reg in_two;
  reg in_half;
  reg in_slice;
  reg in_last;
  reg [TAG_W-1:0] in_tag;
  (* keep *) reg [LANES*UST_CWIDE_W-1:0] in_x_norm;
  (* keep *) reg [LANES*UST_CWIDE_W-1:0] in_y_norm;
  (* keep *) reg [LANES*UST_CWIDE_W-1:0] in_x_cross;
  (* keep *) reg [LANES*UST_CWIDE_W-1:0] in_y_cross;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_two   <= 1'b0;
    end else begin
      in_valid <= gram_in_valid;
      in_two   <= gram_in_two;
    end
  end

  always @(posedge clk) begin
    if (gram_in_valid) begin
      in_half <= gram_in_half;
      in_slice <= gram_in_slice;
      in_last <= gram_in_last;
      in_tag <= gram_in_tag;
      in_x_norm <= gram_in_x;
      in_y_norm <= gram_in_y;
      in_x_cross <= gram_in_x;
      in_y_cross <= gram_in_y;
    end
  end

  // operands: real parts in the low half of each term vector, imaginary in the high half
  wire [TERMS*UST_WIDE_W-1:0] gram_x_norm;
  wire [TERMS*UST_WIDE_W-1:0] gram_y_norm;
  wire [TERMS*UST_WIDE_W-1:0] gram_x_parts;
  wire [TERMS*UST_WIDE_W-1:0] gram_y_parts;
  wire [TERMS*UST_WIDE_W-1:0] gram_y_swap;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_parts
      wire [UST_CWIDE_W-1:0] norm_x = in_x_norm[lane*UST_CWIDE_W+:UST_CWIDE_W];
      wire [UST_CWIDE_W-1:0] norm_y = in_y_norm[lane*UST_CWIDE_W+:UST_CWIDE_W];
      wire [UST_CWIDE_W-1:0] part_x = in_x_cross[lane*UST_CWIDE_W+:UST_CWIDE_W];
      wire [UST_CWIDE_W-1:0] part_y = in_y_cross[lane*UST_CWIDE_W+:UST_CWIDE_W];
      assign gram_x_norm[lane*UST_WIDE_W+:UST_WIDE_W] = norm_x[UST_WIDE_W-1:0];
      assign gram_x_norm[(LANES+lane)*UST_WIDE_W+:UST_WIDE_W] = norm_x[UST_CWIDE_W-1:UST_WIDE_W];
      assign gram_y_norm[lane*UST_WIDE_W+:UST_WIDE_W] = norm_y[UST_WIDE_W-1:0];
      assign gram_y_norm[(LANES+lane)*UST_WIDE_W+:UST_WIDE_W] = norm_y[UST_CWIDE_W-1:UST_WIDE_W];
      assign gram_x_parts[lane*UST_WIDE_W+:UST_WIDE_W] = part_x[UST_WIDE_W-1:0];
      assign gram_x_parts[(LANES+lane)*UST_WIDE_W+:UST_WIDE_W] = part_x[UST_CWIDE_W-1:UST_WIDE_W];
      assign gram_y_parts[lane*UST_WIDE_W+:UST_WIDE_W] = part_y[UST_WIDE_W-1:0];
      assign gram_y_parts[(LANES+lane)*UST_WIDE_W+:UST_WIDE_W] = part_y[UST_CWIDE_W-1:UST_WIDE_W];
      assign gram_y_swap[lane*UST_WIDE_W+:UST_WIDE_W] = part_y[UST_CWIDE_W-1:UST_WIDE_W];
      assign gram_y_swap[(LANES+lane)*UST_WIDE_W+:UST_WIDE_W] = part_y[UST_WIDE_W-1:0];
    end
  endgenerate

  // alpha = sum |x|^2, beta = sum |y|^2, gamma = sum conj(x) y
  wire [EXP_W-1:0] dot_exp[0:QUANTS-1];
  wire signed [SUM_W-1:0] dot_sum[0:QUANTS-1];

  ust_jrot_dot u_dot_alpha (
      .clk(clk),
      .dot_a(gram_x_norm),
      .dot_b(gram_x_norm),
      .dot_neg({TERMS{1'b0}}),
      .dot_exp(dot_exp[Q_ALPHA]),
      .dot_sum(dot_sum[Q_ALPHA])
  );

  ust_jrot_dot u_dot_beta (
      .clk(clk),
      .dot_a(gram_y_norm),
      .dot_b(gram_y_norm),
      .dot_neg({TERMS{1'b0}}),
      .dot_exp(dot_exp[Q_BETA]),
      .dot_sum(dot_sum[Q_BETA])
  );

  ust_jrot_dot u_dot_real (
      .clk(clk),
      .dot_a(gram_x_parts),
      .dot_b(gram_y_parts),
      .dot_neg({TERMS{1'b0}}),
      .dot_exp(dot_exp[Q_REAL]),
      .dot_sum(dot_sum[Q_REAL])
  );

  // xr yi - xi yr
  ust_jrot_dot u_dot_imag (
      .clk(clk),
      .dot_a(gram_x_parts),
      .dot_b(gram_y_swap),
      .dot_neg({{LANES{1'b1}}, {LANES{1'b0}}}),
      .dot_exp(dot_exp[Q_IMAG]),
      .dot_sum(dot_sum[Q_IMAG])
  );

  // control beside the dot products
  reg [DOT_LAT-1:0] dot_valid_pipe;
  reg [DOT_LAT-1:0] dot_half_pipe;
  reg [DOT_LAT-1:0] dot_slice_pipe;
  reg [DOT_LAT-1:0] dot_last_pipe;
  reg [TAG_W-1:0] dot_tag_pipe[0:DOT_LAT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_valid_pipe <= {DOT_LAT{1'b0}};
    end else begin
      dot_valid_pipe <= {dot_valid_pipe[DOT_LAT-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    dot_half_pipe   <= {dot_half_pipe[DOT_LAT-2:0], in_half};
    dot_slice_pipe  <= {dot_slice_pipe[DOT_LAT-2:0], in_slice};
    dot_last_pipe   <= {dot_last_pipe[DOT_LAT-2:0], in_last};
    dot_tag_pipe[0] <= in_tag;
    for (stage = 1; stage < DOT_LAT; stage = stage + 1) begin
      dot_tag_pipe[stage] <= dot_tag_pipe[stage-1];
    end
  end

  wire dot_valid = dot_valid_pipe[DOT_LAT-1];
  wire dot_half = dot_half_pipe[DOT_LAT-1];
  wire dot_slice = dot_slice_pipe[DOT_LAT-1];
  wire dot_last = dot_last_pipe[DOT_LAT-1];
  wire [TAG_W-1:0] dot_tag = dot_tag_pipe[DOT_LAT-1];

  // the first half of a slice waits for the second
  reg [EXP_W-1:0] half_exp[0:QUANTS-1];
  reg signed [SUM_W-1:0] half_sum[0:QUANTS-1];
  integer quant;

  always @(posedge clk) begin
    if (dot_valid && !dot_half) begin
      for (quant = 0; quant < QUANTS; quant = quant + 1) begin
        half_exp[quant] <= dot_exp[quant];
        half_sum[quant] <= dot_sum[quant];
      end
    end
  end

  // slice sums
  wire [EXP_W-1:0] slice_exp[0:QUANTS-1];
  wire signed [SUM_W-1:0] slice_sum[0:QUANTS-1];
  wire [EXP_W-1:0] column_exp[0:QUANTS-1];
  wire signed [SUM_W-1:0] column_sum[0:QUANTS-1];
  reg [EXP_W-1:0] first_exp[0:QUANTS-1];
  reg signed [SUM_W-1:0] first_sum[0:QUANTS-1];

  genvar q;
  generate
    for (q = 0; q < QUANTS; q = q + 1) begin : g_quant
      ust_jrot_comb u_comb_half (
          .clk(clk),
          .comb_a_exp(half_exp[q]),
          .comb_a_sum(half_sum[q]),
          .comb_b_exp(dot_exp[q]),
          .comb_b_sum(dot_sum[q]),
          .comb_exp(slice_exp[q]),
          .comb_sum(slice_sum[q])
      );

      ust_jrot_comb u_comb_slice (
          .clk(clk),
          .comb_a_exp(first_exp[q]),
          .comb_a_sum(first_sum[q]),
          .comb_b_exp(slice_exp[q]),
          .comb_b_sum(slice_sum[q]),
          .comb_exp(column_exp[q]),
          .comb_sum(column_sum[q])
      );
    end
  endgenerate

  reg [COMB_LAT-1:0] slice_valid_pipe;
  reg [COMB_LAT-1:0] slice_slice_pipe;
  reg [COMB_LAT-1:0] slice_last_pipe;
  reg [TAG_W-1:0] slice_tag_pipe[0:COMB_LAT-1];
  reg [COMB_LAT-1:0] column_valid_pipe;
  reg [TAG_W-1:0] column_tag_pipe[0:COMB_LAT-1];
  wire slice_valid = slice_valid_pipe[COMB_LAT-1];
  wire slice_slice = slice_slice_pipe[COMB_LAT-1];
  wire slice_last = slice_last_pipe[COMB_LAT-1];
  wire [TAG_W-1:0] slice_tag = slice_tag_pipe[COMB_LAT-1];
  wire column_valid = column_valid_pipe[COMB_LAT-1];
  wire [TAG_W-1:0] column_tag = column_tag_pipe[COMB_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_pipe  <= {COMB_LAT{1'b0}};
      column_valid_pipe <= {COMB_LAT{1'b0}};
    end else begin
      slice_valid_pipe  <= {slice_valid_pipe[COMB_LAT-2:0], dot_valid & dot_half};
      column_valid_pipe <= {column_valid_pipe[COMB_LAT-2:0], slice_valid && slice_last && in_two};
    end
  end

  always @(posedge clk) begin
    slice_slice_pipe <= {slice_slice_pipe[COMB_LAT-2:0], dot_slice};
    slice_last_pipe <= {slice_last_pipe[COMB_LAT-2:0], dot_last};
    slice_tag_pipe[0] <= dot_tag;
    column_tag_pipe[0] <= slice_tag;
    for (stage = 1; stage < COMB_LAT; stage = stage + 1) begin
      slice_tag_pipe[stage]  <= slice_tag_pipe[stage-1];
      column_tag_pipe[stage] <= column_tag_pipe[stage-1];
    end
  end

  // slice 0 waits for slice 1 when a column has two
  always @(posedge clk) begin
    if (slice_valid && !slice_slice) begin
      for (quant = 0; quant < QUANTS; quant = quant + 1) begin
        first_exp[quant] <= slice_exp[quant];
        first_sum[quant] <= slice_sum[quant];
      end
    end
  end

  // A one-slice column bypasses the slice combine. The choice is registered before the rounding,
  // because its select fans out to every bit of the four sums. A negative sum is registered as
  // its sign and ones' complement, so that the rounding's first stage only adds one.
  wire final_valid = in_two ? column_valid : (slice_valid & slice_last);
  reg sel_valid;
  reg [TAG_W-1:0] sel_tag;
  reg [EXP_W-1:0] sel_exp[0:QUANTS-1];
  reg sel_neg[0:QUANTS-1];
  reg [SUM_W-2:0] sel_ones[0:QUANTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= final_valid;
    end
  end

  always @(posedge clk) begin
    sel_tag <= in_two ? column_tag : slice_tag;
    for (quant = 0; quant < QUANTS; quant = quant + 1) begin
      sel_exp[quant] <= in_two ? column_exp[quant] : slice_exp[quant];
    end
  end

  generate
    for (q = 0; q < QUANTS; q = q + 1) begin : g_sel
      wire [SUM_W-1:0] sel_pick = in_two ? column_sum[q] : slice_sum[q];

      always @(posedge clk) begin
        sel_neg[q]  <= sel_pick[SUM_W-1];
        sel_ones[q] <= sel_pick[SUM_W-2:0] ^ {(SUM_W - 1) {sel_pick[SUM_W-1]}};
      end
    end
  endgenerate

  wire [UST_WIDE_W-1:0] round_y[0:QUANTS-1];

  generate
    for (q = 0; q < QUANTS; q = q + 1) begin : g_round
      ust_jrot_round u_round (
          .clk(clk),
          .round_exp(sel_exp[q]),
          .round_neg(sel_neg[q]),
          .round_ones(sel_ones[q]),
          .round_y(round_y[q])
      );
    end
  endgenerate

  localparam ROUND_LAT = 4;
  reg [ROUND_LAT-1:0] round_valid_pipe;
  reg [TAG_W-1:0] round_tag_pipe[0:ROUND_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_pipe <= {ROUND_LAT{1'b0}};
    end else begin
      round_valid_pipe <= {round_valid_pipe[ROUND_LAT-2:0], sel_valid};
    end
  end

  always @(posedge clk) begin
    round_tag_pipe[0] <= sel_tag;
    for (stage = 1; stage < ROUND_LAT; stage = stage + 1) begin
      round_tag_pipe[stage] <= round_tag_pipe[stage-1];
    end
  end

  assign gram_out_valid = round_valid_pipe[ROUND_LAT-1];
  assign gram_out_alpha = round_y[Q_ALPHA];
  assign gram_out_beta = round_y[Q_BETA];
  assign gram_out_gamma = {round_y[Q_IMAG], round_y[Q_REAL]};
  assign gram_out_tag = round_tag_pipe[ROUND_LAT-1];
  assign gram_busy = |{
      in_valid, dot_valid_pipe, slice_valid_pipe, column_valid_pipe, sel_valid, round_valid_pipe
  };

endmodule
