module wrap_jgram (
    clk,
    rst_n,
    beat_valid,
    beat_tag,
    two_in,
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
  input two_in;
  input [TAG_W-1:0] out_tag_in;
  output gram_out_valid;
  output [UST_WIDE_W-1:0] gram_out_alpha;
  output [UST_WIDE_W-1:0] gram_out_beta;
  output [UST_CWIDE_W-1:0] gram_out_gamma;
  output [TAG_W-1:0] gram_out_tag;
  output gram_busy;

  // A column has one slice (half 0, then half 1, both last) or two (half 0 and half 1 of slice 0,
  // then of slice 1, with last on slice 1), which is the order of ust_jseq's slots through the
  // lanes of ust_jrot (read, not proved). Reset starts a new column, as ust_jrot clears its lane
  // valids. Beats may be any number of cycles apart and may also come while reset is asserted.
  //
  // The column shape follows the job's M, which ust_jctl loads only between jobs, while ust_jrot
  // is idle (read, not proved). Here it takes a new value only at a column boundary while the unit
  // is not busy, which includes every cycle of reset, and then holds until the unit is idle
  // again. A beat in that cycle enters with the new value.
  reg [1:0] phase;
  reg two_held;
  wire busy;

  wire shape_free = (phase == 2'd0) && !busy;
  wire two = shape_free ? two_in : two_held;

  always @(posedge clk) begin
    two_held <= two;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 2'd0;
    end else if (beat_valid) begin
      phase <= two ? phase + 2'd1 : {1'b0, !phase[0]};
    end
  end

  wire half = phase[0];
  wire slice = phase[1];
  wire last = two ? slice : 1'b1;

  // Results are compared from the first reset on, because the unit is only specified from reset.
  // The flag's initial value is the one initial value that the job relies on.
  reg started = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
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
      .gram_in_valid(beat_valid),
      .gram_in_half(half),
      .gram_in_slice(slice),
      .gram_in_last(last),
      .gram_in_two(two),
      .gram_in_x(beat_data),
      .gram_in_y(beat_data),
      .gram_in_tag(out_tag_in),
      .gram_out_valid(out_valid),
      .gram_out_alpha(out_alpha),
      .gram_out_beta(out_beta),
      .gram_out_gamma(out_gamma),
      .gram_out_tag(out_tag),
      .gram_busy(busy)
  );

  // Results are compared only with their valid, as ust_jrot and ust_jang take them. The valid
  // reaches its port one cycle late, because eqy cuts the partitions at every net that a port
  // names, and the masks would then read it as a free input.
  wire shown = started && out_valid;
  reg shown_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_late <= 1'b0;
    end else begin
      shown_late <= shown;
    end
  end

  assign gram_out_valid = started && shown_late;

  assign gram_out_alpha = shown ? out_alpha : {UST_WIDE_W{1'b0}};
  assign gram_out_beta = shown ? out_beta : {UST_WIDE_W{1'b0}};
  assign gram_out_gamma = shown ? out_gamma : {UST_CWIDE_W{1'b0}};
  assign gram_out_tag = shown ? out_tag : {TAG_W{1'b0}};
  assign gram_busy = started && busy;

endmodule
