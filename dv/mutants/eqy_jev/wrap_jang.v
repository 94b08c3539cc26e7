module wrap_jang (
    clk,
    rst_n,
    jctl_job_tau,
    jrot_gram_valid,
    jrot_gram_pair,
    jrot_gram_pad,
    jrot_gram_alpha,
    jrot_gram_beta,
    jrot_gram_gamma,
    jrot_norm_valid,
    jrot_norm_col,
    jrot_norm_alpha,
    jang_rot_valid,
    jang_rot_pair,
    jang_rot_apply,
    jang_rot_c,
    jang_rot_s,
    jang_rot_ratio,
    jang_sig_valid,
    jang_sig_col,
    jang_sig_sigma,
    jang_sig_inv
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"

  localparam LAT = 34;
  localparam COUNT_W = 6;

  input clk;
  input rst_n;
  input [UST_WIDE_W-1:0] jctl_job_tau;
  input jrot_gram_valid;
  input [UST_JEV_PAIR_W-1:0] jrot_gram_pair;
  input jrot_gram_pad;
  input [UST_WIDE_W-1:0] jrot_gram_alpha;
  input [UST_WIDE_W-1:0] jrot_gram_beta;
  input [UST_CWIDE_W-1:0] jrot_gram_gamma;
  input jrot_norm_valid;
  input [UST_JEV_COL_W-1:0] jrot_norm_col;
  input [UST_WIDE_W-1:0] jrot_norm_alpha;
  output jang_rot_valid;
  output [UST_JEV_PAIR_W-1:0] jang_rot_pair;
  output jang_rot_apply;
  output [UST_WIDE_W-1:0] jang_rot_c;
  output [UST_CWIDE_W-1:0] jang_rot_s;
  output [UST_WIDE_W-1:0] jang_rot_ratio;
  output jang_sig_valid;
  output [UST_JEV_COL_W-1:0] jang_sig_col;
  output [UST_WIDE_W-1:0] jang_sig_sigma;
  output [UST_WIDE_W-1:0] jang_sig_inv;

  wire [UST_JEV_PAIR_W-1:0] rot_pair;
  wire sig_valid;
  wire [UST_JEV_COL_W-1:0] sig_col;

  ust_jang u_jang (
      .clk(clk),
      .rst_n(rst_n),
      .jctl_job_tau(jctl_job_tau),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_gram_pair(jrot_gram_pair),
      .jrot_gram_pad(jrot_gram_pad),
      .jrot_gram_alpha(jrot_gram_alpha),
      .jrot_gram_beta(jrot_gram_beta),
      .jrot_gram_gamma(jrot_gram_gamma),
      .jrot_norm_valid(jrot_norm_valid),
      .jrot_norm_col(jrot_norm_col),
      .jrot_norm_alpha(jrot_norm_alpha),
      .jang_rot_valid(jang_rot_valid),
      .jang_rot_pair(rot_pair),
      .jang_rot_apply(jang_rot_apply),
      .jang_rot_c(jang_rot_c),
      .jang_rot_s(jang_rot_s),
      .jang_rot_ratio(jang_rot_ratio),
      .jang_sig_valid(sig_valid),
      .jang_sig_col(sig_col),
      .jang_sig_sigma(jang_sig_sigma),
      .jang_sig_inv(jang_sig_inv)
  );

  // Cycles since the start, up to the latency. The tag and valid pipes are left unmatched, so
  // their outputs are compared only once every stage has been loaded from the inputs, as
  // reset clears the valid pipe but not the tags. The count starts at zero.
  reg [COUNT_W-1:0] filled = {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (filled != LAT) filled <= filled + 1'b1;
  end

  wire full = (filled == LAT);

  // the column is compared only with its valid, as ust_jout takes it only then
  assign jang_rot_pair = full ? rot_pair : {UST_JEV_PAIR_W{1'b0}};
  assign jang_sig_valid = full ? sig_valid : 1'b0;
  assign jang_sig_col = (full && sig_valid) ? sig_col : {UST_JEV_COL_W{1'b0}};

endmodule
