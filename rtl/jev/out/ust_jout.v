module ust_jout (
    clk,
    rst_n,
    jctl_run_start,
    jctl_job_m,
    jctl_job_bmax,
    jctl_job_frac,
    jrot_norm_valid,
    jrot_norm_col,
    jrot_norm_maxpart,
    jang_sig_valid,
    jang_sig_col,
    jang_sig_sigma,
    jang_sig_inv,
    jseq_rank_start,
    jout_done,
    jout_bout,
    jout_fraction,
    jout_rank_deficient,
    jout_eig,
    jout_vexp,
    jout_order,
    jout_inv
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COLS = UST_JEV_COLS;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MAG_W = UST_WIDE_W - 1;
  localparam INSERT_LAT = 1 + UST_MUL_LAT;
  localparam DRAIN = INSERT_LAT + 1;
  localparam COUNT_W = UST_JEV_DIM_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_ONE = UST_EXP_BIAS;
  localparam [UST_BF_EXP_W-1:0] VEXP_OFFSET = UST_EXP_BIAS - 1;

  input clk;
  input rst_n;
  input jctl_run_start;
  input [UST_JEV_DIM_W-1:0] jctl_job_m;
  input [UST_JEV_DIM_W-1:0] jctl_job_bmax;
  input [UST_WIDE_W-1:0] jctl_job_frac;
  input jrot_norm_valid;
  input [UST_JEV_COL_W-1:0] jrot_norm_col;
  // the largest part is never negative
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_WIDE_W-1:0] jrot_norm_maxpart;
  /* verilator lint_on UNUSEDSIGNAL */
  input jang_sig_valid;
  input [UST_JEV_COL_W-1:0] jang_sig_col;
  input [UST_WIDE_W-1:0] jang_sig_sigma;
  input [UST_WIDE_W-1:0] jang_sig_inv;
  input jseq_rank_start;
  output jout_done;
  output [UST_JEV_DIM_W-1:0] jout_bout;
  output [UST_WIDE_W-1:0] jout_fraction;
  output jout_rank_deficient;
  output [UST_JEV_LIST_W-1:0] jout_eig;
  output [UST_JEV_VEXP_W-1:0] jout_vexp;
  output [UST_JEV_ORDER_W-1:0] jout_order;
  output [UST_JEV_LIST_W-1:0] jout_inv;

  integer stage;

  // largest part of each column, kept from its norm request
  reg [MAG_W-1:0] out_maxpart[0:COLS-1];

  always @(posedge clk) begin
    if (jrot_norm_valid) begin
      out_maxpart[jrot_norm_col] <= jrot_norm_maxpart[MAG_W-1:0];
    end
  end

  // exponent of the scaled column: largest part times 1/sigma, rounded as the scale pass rounds
  reg out_sig_valid_s1;
  reg [UST_JEV_COL_W-1:0] out_col_s1;
  reg [UST_WIDE_W-1:0] out_sigma_s1;
  reg [UST_WIDE_W-1:0] out_inv_s1;
  reg [MAG_W-1:0] out_part_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sig_valid_s1 <= 1'b0;
    end else begin
      out_sig_valid_s1 <= jang_sig_valid && ({1'b0, jang_sig_col} < jctl_job_m);
    end
  end

  always @(posedge clk) begin
    out_col_s1   <= jang_sig_col;
    out_sigma_s1 <= jang_sig_sigma;
    out_inv_s1   <= jang_sig_inv;
    out_part_s1  <= out_maxpart[jang_sig_col];
  end

  // only the exponent of the scaled part is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_WIDE_W-1:0] out_scaled_part;
  /* verilator lint_on UNUSEDSIGNAL */

  ust_fp_mul u_part (
      .clk(clk),
      .a  ({1'b0, out_part_s1}),
      .b  (out_inv_s1),
      .y  (out_scaled_part)
  );

  reg [UST_MUL_LAT-1:0] out_insert_pipe;
  reg [UST_JEV_COL_W-1:0] out_col_pipe[0:UST_MUL_LAT-1];
  reg [UST_WIDE_W-1:0] out_sigma_pipe[0:UST_MUL_LAT-1];
  reg [UST_WIDE_W-1:0] out_inv_pipe[0:UST_MUL_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_insert_pipe <= {UST_MUL_LAT{1'b0}};
    end else begin
      out_insert_pipe <= {out_insert_pipe[UST_MUL_LAT-2:0], out_sig_valid_s1};
    end
  end

  always @(posedge clk) begin
    out_col_pipe[0]   <= out_col_s1;
    out_sigma_pipe[0] <= out_sigma_s1;
    out_inv_pipe[0]   <= out_inv_s1;
    for (stage = 1; stage < UST_MUL_LAT; stage = stage + 1) begin
      out_col_pipe[stage]   <= out_col_pipe[stage-1];
      out_sigma_pipe[stage] <= out_sigma_pipe[stage-1];
      out_inv_pipe[stage]   <= out_inv_pipe[stage-1];
    end
  end

  // E_max - 126 as a signed byte, zero for a zero column
  wire [UST_EXP_W-1:0] out_part_exp = out_scaled_part[SIGN_BIT-1:EXP_LSB];
  wire [UST_BF_EXP_W-1:0] out_vexp = (out_part_exp == EXP_ZERO) ? {UST_BF_EXP_W{1'b0}} :
      out_part_exp - VEXP_OFFSET;

  // ranking
  wire [UST_JEV_LIST_W-1:0] out_sigma_list;
  wire [UST_JEV_LIST_W-1:0] out_inv_list;
  wire [UST_JEV_ORDER_W-1:0] out_order_list;
  wire [UST_JEV_VEXP_W-1:0] out_vexp_list;

  ust_jout_sort u_sort (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (jctl_run_start),
      .insert_valid(out_insert_pipe[UST_MUL_LAT-1]),
      .insert_sigma(out_sigma_pipe[UST_MUL_LAT-1][MAG_W-1:0]),
      .insert_inv  (out_inv_pipe[UST_MUL_LAT-1]),
      .insert_col  (out_col_pipe[UST_MUL_LAT-1]),
      .insert_vexp (out_vexp),
      .sigma_list  (out_sigma_list),
      .inv_list    (out_inv_list),
      .order       (out_order_list),
      .vexp_list   (out_vexp_list)
  );

  // prefix sums start once the last sigma has passed the insertion pipeline
  reg [DRAIN-1:0] out_rank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rank_pipe <= {DRAIN{1'b0}};
    end else if (jctl_run_start) begin
      out_rank_pipe <= {DRAIN{1'b0}};
    end else begin
      out_rank_pipe <= {out_rank_pipe[DRAIN-2:0], jseq_rank_start};
    end
  end

  wire [UST_JEV_LIST_W-1:0] out_sums;
  wire out_sums_done;

  ust_jout_acc u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (out_rank_pipe[DRAIN-1]),
      .length    (jctl_job_m),
      .sigma_list(out_sigma_list),
      .sums      (out_sums),
      .done      (out_sums_done)
  );

  // after the sums: S_M is registered (1), f S_M is one rounded product (3), the counts below
  // it are registered (1) and give B_out (1); S_M^2 and its root (13) run beside them, and the
  // fraction takes its product (3) once both are ready
  localparam AT_TOTAL = 1;
  localparam AT_TARGET = AT_TOTAL + UST_MUL_LAT;
  localparam AT_BOUT = AT_TARGET + 2;
  localparam AT_ROOT = AT_TOTAL + UST_MUL_LAT + UST_RSQRT_LAT;
  localparam AT_FRACTION = AT_ROOT + UST_MUL_LAT;

  reg [AT_FRACTION-1:0] out_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event <= {AT_FRACTION{1'b0}};
    end else if (jctl_run_start) begin
      out_event <= {AT_FRACTION{1'b0}};
    end else begin
      out_event <= {out_event[AT_FRACTION-2:0], out_sums_done};
    end
  end

  // rank M - 1 and later B_out - 1 on six bits, so that no read can pass the end of a list
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_JEV_DIM_W-1:0] out_last_full = jctl_job_m - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_JEV_COL_W-1:0] out_last = out_last_full[UST_JEV_COL_W-1:0];

  // the beam rule: f S_M as one rounded product, then the first b with S_b >= f S_M
  reg [UST_WIDE_W-1:0] out_total;

  always @(posedge clk) begin
    out_total <= out_sums[UST_WIDE_W*out_last+:UST_WIDE_W];
  end

  wire [UST_WIDE_W-1:0] out_target;

  ust_fp_mul u_target (
      .clk(clk),
      .a  (jctl_job_frac),
      .b  (out_total),
      .y  (out_target)
  );

  // the prefix sums never fall, so the first b that reaches the target is one more than the
  // number of b up to B_max that stay below it
  reg [COLS-1:0] out_below;
  integer b;

  always @(posedge clk) begin
    for (b = 0; b < COLS; b = b + 1) begin
      out_below[b] <= (b < jctl_job_bmax) && (out_sums[UST_WIDE_W*b+:UST_WIDE_W] < out_target);
    end
  end

  reg [COUNT_W-1:0] out_below_count;
  integer k;

  always @(*) begin
    out_below_count = {COUNT_W{1'b0}};
    for (k = 0; k < COLS; k = k + 1) begin
      out_below_count = out_below_count + {{(COUNT_W - 1) {1'b0}}, out_below[k]};
    end
  end

  wire out_rule_off = (jctl_job_frac[SIGN_BIT-1:EXP_LSB] == EXP_ZERO);
  wire [UST_JEV_DIM_W-1:0] out_bout_rule = (out_below_count >= jctl_job_bmax) ? jctl_job_bmax :
      out_below_count + 1'b1;

  reg [UST_JEV_DIM_W-1:0] out_bout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bout <= {UST_JEV_DIM_W{1'b0}};
    end else if (out_event[AT_BOUT-1]) begin
      out_bout <= out_rule_off ? jctl_job_bmax : out_bout_rule;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_JEV_DIM_W-1:0] out_emit_full = out_bout - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_JEV_COL_W-1:0] out_emit = out_emit_full[UST_JEV_COL_W-1:0];

  // the fraction S_B / S_M = S_B rsqrt(S_M^2), on both sums scaled so that S_M lies in [1, 2)
  wire [UST_EXP_W-1:0] out_total_exp = out_total[SIGN_BIT-1:EXP_LSB];
  wire out_total_zero = (out_total_exp == EXP_ZERO);
  wire [UST_WIDE_W-1:0] out_total_scaled = {1'b0, EXP_ONE, out_total[EXP_LSB-1:0]};
  wire [UST_WIDE_W-1:0] out_total_square;

  ust_fp_mul u_square (
      .clk(clk),
      .a  (out_total_scaled),
      .b  (out_total_scaled),
      .y  (out_total_square)
  );

  wire [UST_WIDE_W-1:0] out_total_rsqrt;

  ust_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (out_total_square),
      .y  (out_total_rsqrt)
  );

  // S_B is at least S_M / 64, so the scaled S_B neither flushes nor saturates; it is ready two
  // cycles after B_out, long before the root
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_WIDE_W-1:0] out_part_sum = out_sums[UST_WIDE_W*out_emit+:UST_WIDE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_EXP_W-1:0] out_part_exp_scaled = out_part_sum[SIGN_BIT-1:EXP_LSB] + EXP_ONE -
      out_total_exp;

  reg [UST_WIDE_W-1:0] out_part_scaled;

  always @(posedge clk) begin
    out_part_scaled <= (out_part_sum[SIGN_BIT-1:EXP_LSB] == EXP_ZERO) ? UST_WIDE_ZERO :
        {1'b0, out_part_exp_scaled, out_part_sum[EXP_LSB-1:0]};
  end

  wire [UST_WIDE_W-1:0] out_fraction_raw;

  ust_fp_mul u_fraction (
      .clk(clk),
      .a  (out_part_scaled),
      .b  (out_total_rsqrt),
      .y  (out_fraction_raw)
  );

  // results, held until the next run
  reg out_done;
  reg [UST_WIDE_W-1:0] out_fraction;
  reg out_rank_deficient;
  reg [UST_JEV_VEXP_W-1:0] out_vexp_emitted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done <= 1'b0;
      out_rank_deficient <= 1'b0;
    end else begin
      out_done <= out_event[AT_FRACTION-1] && !jctl_run_start;
      if (out_event[AT_FRACTION-1]) begin
        out_rank_deficient <= (out_sigma_list[UST_WIDE_W*out_emit+:UST_WIDE_W] == UST_WIDE_ZERO);
      end
    end
  end

  always @(posedge clk) begin
    if (out_event[AT_FRACTION-1]) begin
      out_fraction <= out_total_zero ? UST_WIDE_ZERO : out_fraction_raw;
      for (k = 0; k < COLS; k = k + 1) begin
        out_vexp_emitted[UST_BF_EXP_W*k+:UST_BF_EXP_W] <= (k < out_bout) ?
            out_vexp_list[UST_BF_EXP_W*k+:UST_BF_EXP_W] : {UST_BF_EXP_W{1'b0}};
      end
    end
  end

  assign jout_done = out_done;
  assign jout_bout = out_bout;
  assign jout_fraction = out_fraction;
  assign jout_rank_deficient = out_rank_deficient;
  assign jout_eig = out_sigma_list;
  assign jout_vexp = out_vexp_emitted;
  assign jout_order = out_order_list;
  assign jout_inv = out_inv_list;

endmodule
