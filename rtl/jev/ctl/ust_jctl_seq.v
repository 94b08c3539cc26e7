module ust_jctl_seq (
    clk,
    rst_n,
    reg_enable,
    q_empty,
    q_head,
    seq_q_pop,
    comp_full,
    seq_comp_push,
    seq_comp_data,
    seq_busy,
    jctl_cmd_valid,
    jdma_cmd_ready,
    jctl_cmd_op,
    jctl_cmd_addr,
    jctl_job_m,
    jctl_job_bout,
    jctl_rec_data,
    jdma_cmd_done,
    jdma_cmd_err,
    jdma_desc_data,
    jdma_load_emax,
    jdma_load_not_psd,
    jctl_run_start,
    jctl_job_sweeps,
    jctl_job_tau,
    jctl_job_bmax,
    jctl_job_frac,
    jseq_sweeps_run,
    jseq_rotations,
    jseq_ratio,
    jseq_converged,
    jout_done,
    jout_bout,
    jout_fraction,
    jout_rank_deficient
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_fmt.vh"
  `include "ust_regs.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam Q_ADDR_W = 26;
  localparam ALIGN_W = 6;
  localparam TAG_W = 16;
  localparam STW_W = 20;
  localparam COMP_W = TAG_W + STW_W;
  localparam REASON_W = 8;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_DESC = 4'd1;
  localparam [STATE_W-1:0] ST_CHECK = 4'd2;
  localparam [STATE_W-1:0] ST_LOAD = 4'd3;
  localparam [STATE_W-1:0] ST_RUN = 4'd4;
  localparam [STATE_W-1:0] ST_CORE = 4'd5;
  localparam [STATE_W-1:0] ST_VEC = 4'd6;
  localparam [STATE_W-1:0] ST_VAL = 4'd7;
  localparam [STATE_W-1:0] ST_REC = 4'd8;
  localparam [STATE_W-1:0] ST_RETIRE = 4'd9;

  localparam [UST_WIDE_W-1:0] FRAC_ONE = UST_WIDE_ONE;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_JEV_DIM_W-1:0] M_MIN = 2;
  localparam [UST_JEV_DIM_W-1:0] M_MAX = UST_JEV_M_MAX;

  input clk;
  input rst_n;
  input reg_enable;
  input q_empty;
  input [Q_ADDR_W-1:0] q_head;
  output seq_q_pop;
  input comp_full;
  output seq_comp_push;
  output [COMP_W-1:0] seq_comp_data;
  output seq_busy;
  output reg jctl_cmd_valid;
  input jdma_cmd_ready;
  output reg [2:0] jctl_cmd_op;
  output reg [ADDR_W-1:0] jctl_cmd_addr;
  output reg [UST_JEV_DIM_W-1:0] jctl_job_m;
  output reg [UST_JEV_DIM_W-1:0] jctl_job_bout;
  output [UST_JEV_REC_W-1:0] jctl_rec_data;
  input jdma_cmd_done;
  input jdma_cmd_err;
  // words 8 to 15 of the descriptor are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_JEV_DESC_W-1:0] jdma_desc_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_BF_EXP_W-1:0] jdma_load_emax;
  input jdma_load_not_psd;
  output reg jctl_run_start;
  output reg [UST_JEV_SWEEP_W-1:0] jctl_job_sweeps;
  output reg [UST_WIDE_W-1:0] jctl_job_tau;
  output reg [UST_JEV_DIM_W-1:0] jctl_job_bmax;
  output reg [UST_WIDE_W-1:0] jctl_job_frac;
  input [UST_JEV_SWEEP_W-1:0] jseq_sweeps_run;
  input [UST_JEV_ROT_W-1:0] jseq_rotations;
  input [UST_WIDE_W-1:0] jseq_ratio;
  input jseq_converged;
  input jout_done;
  input [UST_JEV_DIM_W-1:0] jout_bout;
  input [UST_WIDE_W-1:0] jout_fraction;
  input jout_rank_deficient;

  reg [STATE_W-1:0] seq_state;
  reg seq_cmd_sent;

  // job fields
  reg [ADDR_W-1:0] job_desc_addr;
  reg [TAG_W-1:0] job_tag;
  reg [ADDR_W-1:0] job_r_addr;
  reg [ADDR_W-1:0] job_vec_addr;
  reg [ADDR_W-1:0] job_val_addr;
  reg [ADDR_W-1:0] job_rec_addr;
  reg [REASON_W-1:0] job_reason;

  // record fields
  reg [3:0] rec_code;
  reg [REASON_W-1:0] rec_reason;
  reg rec_converged;
  reg rec_not_psd;
  reg rec_rank_deficient;
  reg [UST_BF_EXP_W-1:0] rec_emax;
  reg [UST_JEV_SWEEP_W-1:0] rec_sweeps;
  reg [UST_JEV_ROT_W-1:0] rec_rotations;
  reg [UST_WIDE_W-1:0] rec_ratio;
  reg [UST_WIDE_W-1:0] rec_fraction;
  reg rec_computed;
  reg rec_write_failed;

  wire [31:0] desc_word[0:UST_JDESC_WORDS-1];
  genvar g;
  generate
    for (g = 0; g < UST_JDESC_WORDS; g = g + 1) begin : g_word
      assign desc_word[g] = jdma_desc_data[32*g+:32];
    end
  endgenerate

  // validation, lowest reason first
  wire [UST_JEV_DIM_W-1:0] desc_m = desc_word[UST_JDESC_SIZE][UST_JDESC_M_LSB+:UST_JEV_DIM_W];
  wire [UST_JEV_DIM_W-1:0] desc_bmax = desc_word[UST_JDESC_SIZE][UST_JDESC_BMAX_LSB+:UST_JEV_DIM_W];
  wire [UST_JEV_SWEEP_W-1:0] desc_sweeps =
      desc_word[UST_JDESC_SIZE][UST_JDESC_SWEEPS_LSB+:UST_JEV_SWEEP_W];
  wire [UST_WIDE_W-1:0] desc_frac = desc_word[UST_JDESC_FRAC];
  wire [UST_WIDE_W-1:0] desc_tau = desc_word[UST_JDESC_TAU];
  wire [UST_EXP_W-1:0] frac_exp = desc_frac[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] tau_exp = desc_tau[SIGN_BIT-1:EXP_LSB];

  wire bad_m = (desc_m < M_MIN) || (desc_m > M_MAX);
  wire bad_bmax = (desc_bmax == {UST_JEV_DIM_W{1'b0}}) || (desc_bmax > desc_m);
  wire bad_sweeps = (desc_sweeps == {UST_JEV_SWEEP_W{1'b0}});
  wire bad_frac = (frac_exp != EXP_ZERO) && (desc_frac[SIGN_BIT] || (desc_frac > FRAC_ONE));
  wire bad_tau = (tau_exp != EXP_ZERO) && (desc_tau[SIGN_BIT] || (tau_exp == EXP_SAT));
  wire bad_r = |desc_word[UST_JDESC_R_ADDR][ALIGN_W-1:0];
  wire bad_vec = |desc_word[UST_JDESC_VEC_ADDR][ALIGN_W-1:0];
  wire bad_val = |desc_word[UST_JDESC_VAL_ADDR][ALIGN_W-1:0];
  wire bad_rec = |desc_word[UST_JDESC_REC_ADDR][ALIGN_W-1:0];

  reg [REASON_W-1:0] desc_reason;
  always @(*) begin
    if (bad_m) desc_reason = UST_JRJ_M;
    else if (bad_bmax) desc_reason = UST_JRJ_BMAX;
    else if (bad_sweeps) desc_reason = UST_JRJ_SWEEPS;
    else if (bad_frac) desc_reason = UST_JRJ_FRAC;
    else if (bad_tau) desc_reason = UST_JRJ_TAU;
    else if (bad_r) desc_reason = UST_JRJ_R_ADDR;
    else if (bad_vec) desc_reason = UST_JRJ_VEC_ADDR;
    else if (bad_val) desc_reason = UST_JRJ_VAL_ADDR;
    else if (bad_rec) desc_reason = UST_JRJ_REC_ADDR;
    else desc_reason = {REASON_W{1'b0}};
  end

  wire cmd_fire = jctl_cmd_valid && jdma_cmd_ready;
  wire cmd_end = seq_cmd_sent && jdma_cmd_done;
  wire take = (seq_state == ST_IDLE) && reg_enable && !q_empty;
  wire retire = (seq_state == ST_RETIRE) && !comp_full;

  assign seq_q_pop = take;
  assign seq_busy = (seq_state != ST_IDLE);
  assign seq_comp_push = retire;

  // status word of the record and of the completion
  wire [STW_W-1:0] rec_bits = {
    rec_rank_deficient,
    rec_not_psd,
    ~rec_converged & rec_computed,
    rec_converged & rec_computed,
    {UST_JST_CONVERGED{1'b0}}
  };
  wire [STW_W-1:0] rec_status = rec_bits | ({{(STW_W - REASON_W) {1'b0}}, rec_reason} << 8) |
      {{(STW_W - 4) {1'b0}}, rec_code};
  wire [STW_W-1:0] comp_status = rec_write_failed ?
      (rec_bits | {{(STW_W - 4) {1'b0}}, UST_ST_WRITE_ERROR}) : rec_status;
  assign seq_comp_data = {job_tag, comp_status};

  wire [31:0] rec_word[0:UST_JREC_WORDS-1];
  assign rec_word[UST_JREC_STATUS] = {{(32 - STW_W) {1'b0}}, rec_status};
  assign rec_word[UST_JREC_TAG] = {{(32 - TAG_W) {1'b0}}, job_tag};
  assign rec_word[UST_JREC_EMAX] = {{(32 - UST_BF_EXP_W) {rec_emax[UST_BF_EXP_W-1]}}, rec_emax};
  assign rec_word[UST_JREC_SWEEPS] = {{(32 - UST_JEV_SWEEP_W) {1'b0}}, rec_sweeps};
  assign rec_word[UST_JREC_ROTATIONS] = {{(32 - UST_JEV_ROT_W) {1'b0}}, rec_rotations};
  assign rec_word[UST_JREC_RATIO] = rec_ratio;
  assign rec_word[UST_JREC_BOUT] = {{(32 - UST_JEV_DIM_W) {1'b0}}, jctl_job_bout};
  assign rec_word[UST_JREC_FRACTION] = rec_fraction;
  generate
    for (g = UST_JREC_FRACTION + 1; g < UST_JREC_WORDS; g = g + 1) begin : g_rec_zero
      assign rec_word[g] = 32'd0;
    end
    for (g = 0; g < UST_JREC_WORDS; g = g + 1) begin : g_rec
      assign jctl_rec_data[32*g+:32] = rec_word[g];
    end
  endgenerate

  // descriptor fields, held from the descriptor read to the completion
  always @(posedge clk) begin
    if (cmd_end && seq_state == ST_DESC) begin
      jctl_job_m <= desc_m;
      jctl_job_bmax <= desc_bmax;
      jctl_job_sweeps <= desc_sweeps;
      jctl_job_frac <= (frac_exp == EXP_ZERO) ? UST_WIDE_ZERO : desc_frac;
      jctl_job_tau <= (tau_exp == EXP_ZERO) ? UST_WIDE_ZERO : desc_tau;
      job_r_addr <= desc_word[UST_JDESC_R_ADDR];
      job_vec_addr <= desc_word[UST_JDESC_VEC_ADDR];
      job_val_addr <= desc_word[UST_JDESC_VAL_ADDR];
      job_rec_addr <= desc_word[UST_JDESC_REC_ADDR];
      job_reason <= desc_reason;
    end
  end

  // the command of each state, raised on entry and held until taken
  always @(*) begin
    case (seq_state)
      ST_LOAD: begin
        jctl_cmd_op   = UST_JCMD_LOAD;
        jctl_cmd_addr = job_r_addr;
      end
      ST_VEC: begin
        jctl_cmd_op   = UST_JCMD_VEC;
        jctl_cmd_addr = job_vec_addr;
      end
      ST_VAL: begin
        jctl_cmd_op   = UST_JCMD_VAL;
        jctl_cmd_addr = job_val_addr;
      end
      ST_REC: begin
        jctl_cmd_op   = UST_JCMD_REC;
        jctl_cmd_addr = job_rec_addr;
      end
      default: begin
        jctl_cmd_op   = UST_JCMD_DESC;
        jctl_cmd_addr = job_desc_addr;
      end
    endcase
  end

  always @(posedge clk) begin
    if (take) job_desc_addr <= {q_head, {ALIGN_W{1'b0}}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      seq_cmd_sent <= 1'b0;
      jctl_cmd_valid <= 1'b0;
      jctl_run_start <= 1'b0;
      jctl_job_bout <= {UST_JEV_DIM_W{1'b0}};
      job_tag <= {TAG_W{1'b0}};
      rec_code <= UST_ST_OK;
      rec_reason <= {REASON_W{1'b0}};
      rec_converged <= 1'b0;
      rec_not_psd <= 1'b0;
      rec_rank_deficient <= 1'b0;
      rec_emax <= {UST_BF_EXP_W{1'b0}};
      rec_sweeps <= {UST_JEV_SWEEP_W{1'b0}};
      rec_rotations <= {UST_JEV_ROT_W{1'b0}};
      rec_ratio <= UST_WIDE_ZERO;
      rec_fraction <= UST_WIDE_ZERO;
      rec_computed <= 1'b0;
      rec_write_failed <= 1'b0;
    end else begin
      jctl_run_start <= 1'b0;

      // one command in flight, from its handshake to its done
      if (cmd_fire) begin
        jctl_cmd_valid <= 1'b0;
        seq_cmd_sent   <= 1'b1;
      end
      if (cmd_end) seq_cmd_sent <= 1'b0;

      case (seq_state)
        ST_IDLE: begin
          if (take) begin
            seq_state <= ST_DESC;
            jctl_cmd_valid <= 1'b1;
            job_tag <= {TAG_W{1'b0}};
            rec_code <= UST_ST_OK;
            rec_reason <= {REASON_W{1'b0}};
            rec_converged <= 1'b0;
            rec_not_psd <= 1'b0;
            rec_rank_deficient <= 1'b0;
            rec_emax <= {UST_BF_EXP_W{1'b0}};
            rec_sweeps <= {UST_JEV_SWEEP_W{1'b0}};
            rec_rotations <= {UST_JEV_ROT_W{1'b0}};
            rec_ratio <= UST_WIDE_ZERO;
            rec_fraction <= UST_WIDE_ZERO;
            rec_computed <= 1'b0;
            rec_write_failed <= 1'b0;
            jctl_job_bout <= {UST_JEV_DIM_W{1'b0}};
          end
        end
        ST_DESC: begin
          if (cmd_end) begin
            if (jdma_cmd_err) begin
              rec_code  <= UST_ST_DESC_ERROR;
              seq_state <= ST_RETIRE;
            end else begin
              job_tag   <= desc_word[UST_JDESC_TAG][TAG_W-1:0];
              seq_state <= ST_CHECK;
            end
          end
        end
        ST_CHECK: begin
          if (job_reason != {REASON_W{1'b0}}) begin
            rec_code   <= UST_ST_REJECTED;
            rec_reason <= job_reason;
            // a lower reason may hide a misaligned record address, so the address decides
            if (|job_rec_addr[ALIGN_W-1:0]) begin
              seq_state <= ST_RETIRE;
            end else begin
              seq_state <= ST_REC;
              jctl_cmd_valid <= 1'b1;
            end
          end else begin
            seq_state <= ST_LOAD;
            jctl_cmd_valid <= 1'b1;
          end
        end
        ST_LOAD: begin
          if (cmd_end) begin
            if (jdma_cmd_err) begin
              rec_code <= UST_ST_READ_ERROR;
              seq_state <= ST_REC;
              jctl_cmd_valid <= 1'b1;
            end else begin
              rec_emax <= jdma_load_emax;
              rec_not_psd <= jdma_load_not_psd;
              seq_state <= ST_RUN;
            end
          end
        end
        ST_RUN: begin
          jctl_run_start <= 1'b1;
          seq_state <= ST_CORE;
        end
        ST_CORE: begin
          if (jout_done) begin
            rec_computed <= 1'b1;
            rec_converged <= jseq_converged;
            rec_sweeps <= jseq_sweeps_run;
            rec_rotations <= jseq_rotations;
            rec_ratio <= jseq_ratio;
            rec_fraction <= jout_fraction;
            rec_rank_deficient <= jout_rank_deficient;
            jctl_job_bout <= jout_bout;
            seq_state <= ST_VEC;
            jctl_cmd_valid <= 1'b1;
          end
        end
        ST_VEC: begin
          if (cmd_end) begin
            if (jdma_cmd_err) rec_code <= UST_ST_WRITE_ERROR;
            seq_state <= ST_VAL;
            jctl_cmd_valid <= 1'b1;
          end
        end
        ST_VAL: begin
          if (cmd_end) begin
            if (jdma_cmd_err) rec_code <= UST_ST_WRITE_ERROR;
            seq_state <= ST_REC;
            jctl_cmd_valid <= 1'b1;
          end
        end
        ST_REC: begin
          if (cmd_end) begin
            rec_write_failed <= jdma_cmd_err;
            seq_state <= ST_RETIRE;
          end
        end
        ST_RETIRE: begin
          if (retire) seq_state <= ST_IDLE;
        end
        default: seq_state <= ST_IDLE;
      endcase
    end
  end

endmodule
