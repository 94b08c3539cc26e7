module wrap_jgram (
    clk,
    rst_n,
    beat_valid,
    beat_tag,
    out_tag_in,
    gram_out_valid,
    gram_out_alpha,
    gram_out_beta,
    gram_out_gamma,
    gram_out_tag,
    gram_busy
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"

  localparam TAG_W = 20;
  localparam HALF_W = UST_JEV_LANES * UST_CWIDE_W;

  input clk;
  input rst_n;
  input beat_valid;
  input [1:0] beat_tag;
  input [TAG_W-1:0] out_tag_in;
  output gram_out_valid;
  output [UST_WIDE_W-1:0] gram_out_alpha;
  output [UST_WIDE_W-1:0] gram_out_beta;
  output [UST_CWIDE_W-1:0] gram_out_gamma;
  output [TAG_W-1:0] gram_out_tag;
  output gram_busy;

  // Assumptions at the unit's ports: every column has two slices, and its beats come in order,
  // half 0 and half 1 of slice 0, then of slice 1, with last on slice 1. The order is that of ust_jseq's slots through the lanes of ust_jrot (read, not
  // proved). A gap between beats lasts at most GAP_MAX cycles. Every register of the unit holds
  // a value it keeps until the next beat once 20 cycles have passed without one, so a longer gap
  // only repeats the state of its cycle GAP_MAX, and the bound leaves out no result.
  localparam GAP_MAX = 24;
  localparam GAP_W = 5;

  // The order registers are set by reset, so that gold and gate run the same order from it.
  // Before the first reset they are unknown, and so is every result of the gold side.
  reg [1:0] phase;
  reg [GAP_W-1:0] gap;
  wire beat = beat_valid || (gap == GAP_MAX);
  wire half = phase[0];
  wire slice = phase[1];
  wire last = slice;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 2'd0;
      gap   <= {GAP_W{1'b0}};
    end else begin
      if (beat) phase <= phase + 2'd1;
      gap <= beat ? {GAP_W{1'b0}} : gap + 1'b1;
    end
  end

  // each beat's operands carry its tag, which the stand-in dot products pass on
  wire [HALF_W-1:0] beat_data = {{(HALF_W - 2) {1'b0}}, beat_tag};

  wire out_valid;
  wire [UST_WIDE_W-1:0] out_alpha;
  wire [UST_WIDE_W-1:0] out_beta;
  wire [UST_CWIDE_W-1:0] out_gamma;
  wire [TAG_W-1:0] out_tag;

  ust_jrot_gram #(
      .TAG_W(TAG_W)
  ) u_gram (
      .clk(clk),
      .rst_n(rst_n),
      .gram_in_valid(beat),
      .gram_in_half(half),
      .gram_in_slice(slice),
      .gram_in_last(last),
      .gram_in_two(1'b1),
      .gram_in_x(beat_data),
      .gram_in_y(beat_data),
      .gram_in_tag(out_tag_in),
      .gram_out_valid(out_valid),
      .gram_out_alpha(out_alpha),
      .gram_out_beta(out_beta),
      .gram_out_gamma(out_gamma),
      .gram_out_tag(out_tag),
      .gram_busy(gram_busy)
  );

  // results are compared only with their valid, which is all that ust_jrot and ust_jang take
  assign gram_out_valid = out_valid;
  assign gram_out_alpha = out_valid ? out_alpha : {UST_WIDE_W{1'b0}};
  assign gram_out_beta = out_valid ? out_beta : {UST_WIDE_W{1'b0}};
  assign gram_out_gamma = out_valid ? out_gamma : {UST_CWIDE_W{1'b0}};
  assign gram_out_tag = out_valid ? out_tag : {TAG_W{1'b0}};

endmodule
