module ust_jseq (
    clk,
    rst_n,
    jctl_run_start,
    jctl_job_m,
    jctl_job_sweeps,
    jang_rot_valid,
    jang_rot_pair,
    jang_rot_apply,
    jang_rot_c,
    jang_rot_s,
    jang_rot_ratio,
    jang_sig_valid,
    jrot_gram_valid,
    jrot_mem_we,
    jrot_mem_addr,
    jrot_idle,
    jout_done,
    jout_bout,
    jout_order,
    jout_inv,
    jdma_vec_start,
    jdma_vec_credit,
    jseq_mem_re,
    jseq_mem_addr,
    jseq_op_valid,
    jseq_op_bubble,
    jseq_op_side,
    jseq_op_slice,
    jseq_op_last,
    jseq_op_col,
    jseq_op_pair,
    jseq_op_mode,
    jseq_op_cp,
    jseq_op_cq,
    jseq_op_s,
    jseq_sweeps_run,
    jseq_rotations,
    jseq_ratio,
    jseq_converged,
    jseq_rank_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COLS = UST_JEV_COLS;
  localparam PAIRS = UST_JEV_PAIRS;
  localparam COL_W = UST_JEV_COL_W;
  localparam PAIR_W = UST_JEV_PAIR_W;
  localparam DIM_W = UST_JEV_DIM_W;
  localparam SWEEP_W = UST_JEV_SWEEP_W;
  localparam ROT_W = UST_JEV_ROT_W;
  localparam CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDITS = UST_JEV_VEC_CREDITS;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_FIRST = 4'd1;
  localparam [3:0] ST_SWEEP = 4'd2;
  localparam [3:0] ST_DRAIN = 4'd3;
  localparam [3:0] ST_NORM = 4'd4;
  localparam [3:0] ST_SIGMA = 4'd5;
  localparam [3:0] ST_RANK = 4'd6;
  localparam [3:0] ST_VEC = 4'd7;
  localparam [3:0] ST_SCALE = 4'd8;

  input clk;
  input rst_n;
  input jctl_run_start;
  input [DIM_W-1:0] jctl_job_m;
  input [SWEEP_W-1:0] jctl_job_sweeps;
  input jang_rot_valid;
  input [PAIR_W-1:0] jang_rot_pair;
  input jang_rot_apply;
  input [UST_WIDE_W-1:0] jang_rot_c;
  input [UST_CWIDE_W-1:0] jang_rot_s;
  input [UST_WIDE_W-1:0] jang_rot_ratio;
  input jang_sig_valid;
  input jrot_gram_valid;
  input jrot_mem_we;
  input [UST_JEV_MADDR_W-1:0] jrot_mem_addr;
  input jrot_idle;
  input jout_done;
  input [DIM_W-1:0] jout_bout;
  input [UST_JEV_ORDER_W-1:0] jout_order;
  input [UST_JEV_LIST_W-1:0] jout_inv;
  input jdma_vec_start;
  input jdma_vec_credit;
  output reg jseq_mem_re;
  output reg [UST_JEV_MADDR_W-1:0] jseq_mem_addr;
  output reg jseq_op_valid;
  output reg jseq_op_bubble;
  output reg jseq_op_side;
  output reg jseq_op_slice;
  output reg jseq_op_last;
  output reg [COL_W-1:0] jseq_op_col;
  output reg [PAIR_W-1:0] jseq_op_pair;
  output reg [1:0] jseq_op_mode;
  output reg [UST_WIDE_W-1:0] jseq_op_cp;
  output reg [UST_WIDE_W-1:0] jseq_op_cq;
  output reg [UST_CWIDE_W-1:0] jseq_op_s;
  output reg [SWEEP_W-1:0] jseq_sweeps_run;
  output reg [ROT_W-1:0] jseq_rotations;
  output reg [UST_WIDE_W-1:0] jseq_ratio;
  output reg jseq_converged;
  output reg jseq_rank_start;

  // job shape
  wire [DIM_W-1:0] seq_pairs = (jctl_job_m + 1'b1) >> 1;
  wire [DIM_W-1:0] seq_steps = {seq_pairs[DIM_W-2:0], 1'b0} - 1'b1;
  wire seq_two = (jctl_job_m > UST_JEV_SLICE);
  wire seq_multi = (seq_pairs > 1);
  wire [1:0] seq_last_slot = seq_two ? 2'd3 : 2'd1;

  reg [3:0] seq_state;
  reg [1:0] seq_mode;

  // circle-method arrangement, top and bottom rows
  reg [COL_W-1:0] seq_top[0:PAIRS-1];
  reg [COL_W-1:0] seq_bottom[0:PAIRS-1];

  // rotation table, double-buffered by step
  reg [PAIRS-1:0] rt_valid[0:1];
  reg [UST_WIDE_W-1:0] rt_c[0:2*PAIRS-1];
  reg [UST_CWIDE_W-1:0] rt_s[0:2*PAIRS-1];
  reg rt_res_par;
  reg rt_iss_par;

  // columns with writes in flight
  reg [COLS-1:0] sb_busy;

  // issue
  reg iss_active;
  reg iss_bubble;
  reg [1:0] iss_slot;
  reg [DIM_W-1:0] iss_index;
  reg [COL_W-1:0] iss_p;
  reg [COL_W-1:0] iss_q;
  reg [UST_WIDE_W-1:0] iss_cp;
  reg [UST_WIDE_W-1:0] iss_cq;
  reg [UST_CWIDE_W-1:0] iss_s;
  reg iss_pass_end;
  reg [DIM_W-1:0] iss_step;
  reg [SWEEP_W-1:0] iss_sweep;
  reg [CREDIT_W-1:0] vec_credits;

  // sweep results, counted as the rotations come back
  reg [DIM_W-1:0] res_step;
  reg [ROT_W-1:0] res_count;
  reg [UST_WIDE_W-1:0] res_ratio;
  reg [ROT_W-1:0] res_last_count;
  reg [UST_WIDE_W-1:0] res_last_ratio;
  reg [ROT_W:0] res_outstanding;
  reg [DIM_W-1:0] sig_count;

  wire in_pass = (seq_state == ST_FIRST) || (seq_state == ST_SWEEP) || (seq_state == ST_NORM) ||
      (seq_state == ST_SCALE);
  wire [DIM_W-1:0] pass_count = (seq_state == ST_SCALE) ? jout_bout : seq_pairs;
  wire pairs_left = (iss_index < pass_count);
  wire [PAIR_W-1:0] iss_pair = iss_index[PAIR_W-1:0];

  // the candidate pair
  wire [COL_W-1:0] rank_col = jout_order[iss_index[COL_W-1:0]*COL_W+:COL_W];
  wire [UST_WIDE_W-1:0] rank_inv = jout_inv[iss_index[COL_W-1:0]*UST_WIDE_W+:UST_WIDE_W];
  wire [COL_W-1:0] natural_p = {iss_pair, 1'b0};
  wire [COL_W-1:0] natural_q = {iss_pair, 1'b1};
  reg [COL_W-1:0] cand_p;
  reg [COL_W-1:0] cand_q;
  reg cand_ready;
  wire [5:0] rt_iss_entry = {rt_iss_par, iss_pair};

  always @(*) begin
    case (seq_state)
      ST_SWEEP: begin
        cand_p = seq_top[iss_pair];
        cand_q = seq_bottom[iss_pair];
        cand_ready = rt_valid[rt_iss_par][iss_pair] && !sb_busy[cand_p] && !sb_busy[cand_q];
      end
      ST_SCALE: begin
        cand_p = rank_col;
        cand_q = rank_col;
        cand_ready = (vec_credits >= (seq_two ? 4'd2 : 4'd1));
      end
      default: begin
        cand_p = natural_p;
        cand_q = natural_q;
        cand_ready = 1'b1;
      end
    endcase
  end

  wire pair_start = in_pass && !iss_active && !iss_pass_end && pairs_left && cand_ready;
  wire bubble_start = in_pass && !iss_active && !iss_pass_end && !pairs_left &&
      (seq_state == ST_SWEEP) && seq_multi && !iss_bubble;
  wire slot_end = iss_active && (iss_slot == seq_last_slot);
  wire pass_last = (seq_state != ST_SWEEP) || !seq_multi || iss_bubble;

  // the operation of this cycle
  wire op_now = pair_start || bubble_start || iss_active;
  wire [1:0] op_slot = iss_active ? iss_slot : 2'd0;
  wire [COL_W-1:0] op_p = pair_start ? cand_p : iss_p;
  wire [COL_W-1:0] op_q = pair_start ? cand_q : iss_q;
  wire op_bubble = iss_active ? iss_bubble : bubble_start;
  wire [COL_W-1:0] op_col = op_slot[0] ? op_q : op_p;

  reg [UST_WIDE_W-1:0] cand_cp;
  reg [UST_WIDE_W-1:0] cand_cq;
  reg [UST_CWIDE_W-1:0] cand_s;

  always @(*) begin
    case (seq_state)
      ST_SWEEP: begin
        cand_cp = rt_c[rt_iss_entry];
        cand_cq = rt_c[rt_iss_entry];
        cand_s  = rt_s[rt_iss_entry];
      end
      ST_SCALE: begin
        cand_cp = rank_inv;
        cand_cq = rank_inv;
        cand_s  = {UST_CWIDE_W{1'b0}};
      end
      default: begin
        cand_cp = UST_WIDE_ONE;
        cand_cq = UST_WIDE_ONE;
        cand_s  = {UST_CWIDE_W{1'b0}};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jseq_mem_re   <= 1'b0;
      jseq_op_valid <= 1'b0;
    end else begin
      jseq_mem_re   <= op_now && !op_bubble;
      jseq_op_valid <= op_now;
    end
  end

  always @(posedge clk) begin
    if (op_now) begin
      jseq_mem_addr <= {op_col, op_slot[1]};
      jseq_op_bubble <= op_bubble;
      jseq_op_side <= op_slot[0];
      jseq_op_slice <= op_slot[1];
      jseq_op_last <= (op_slot[1] == seq_two);
      jseq_op_col <= op_col;
      jseq_op_pair <= iss_pair;
      jseq_op_mode <= seq_mode;
      jseq_op_cp <= pair_start ? cand_cp : iss_cp;
      jseq_op_cq <= pair_start ? cand_cq : iss_cq;
      jseq_op_s <= pair_start ? cand_s : iss_s;
    end
  end

  // arrangement after one step
  integer i;

  always @(posedge clk) begin
    if (jctl_run_start) begin
      for (i = 0; i < PAIRS; i = i + 1) begin
        seq_top[i] <= {i[PAIR_W-1:0], 1'b0};
        seq_bottom[i] <= {i[PAIR_W-1:0], 1'b1};
      end
    end else if (iss_pass_end && seq_state == ST_SWEEP && seq_multi) begin
      for (i = 1; i < PAIRS; i = i + 1) begin
        if (i == 1) begin
          seq_top[i] <= seq_bottom[0];
        end else if (i[DIM_W-1:0] < seq_pairs) begin
          seq_top[i] <= seq_top[i-1];
        end
      end
      for (i = 0; i < PAIRS - 1; i = i + 1) begin
        if (i[DIM_W-1:0] + 1'b1 < seq_pairs) begin
          seq_bottom[i] <= seq_bottom[i+1];
        end else if (i[DIM_W-1:0] + 1'b1 == seq_pairs) begin
          seq_bottom[i] <= seq_top[i];
        end
      end
      if (seq_pairs == PAIRS) begin
        seq_bottom[PAIRS-1] <= seq_top[PAIRS-1];
      end
    end
  end

  // issue state
  wire sweep_last_step = (iss_step == seq_steps - 1'b1);
  wire sweep_stop = (res_last_count == {ROT_W{1'b0}}) || (iss_sweep == jctl_job_sweeps);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      seq_mode <= UST_JMODE_FIRST;
      iss_active <= 1'b0;
      iss_bubble <= 1'b0;
      iss_slot <= 2'd0;
      iss_index <= {DIM_W{1'b0}};
      iss_pass_end <= 1'b0;
      iss_step <= {DIM_W{1'b0}};
      iss_sweep <= {SWEEP_W{1'b0}};
      rt_iss_par <= 1'b0;
      vec_credits <= CREDITS;
      jseq_sweeps_run <= {SWEEP_W{1'b0}};
      jseq_rotations <= {ROT_W{1'b0}};
      jseq_ratio <= {UST_WIDE_W{1'b0}};
      jseq_converged <= 1'b0;
    end else if (jctl_run_start) begin
      seq_state <= ST_FIRST;
      seq_mode <= UST_JMODE_FIRST;
      iss_active <= 1'b0;
      iss_bubble <= 1'b0;
      iss_slot <= 2'd0;
      iss_index <= {DIM_W{1'b0}};
      iss_pass_end <= 1'b0;
      iss_step <= {DIM_W{1'b0}};
      iss_sweep <= {{(SWEEP_W - 1) {1'b0}}, 1'b1};
      rt_iss_par <= 1'b0;
      vec_credits <= CREDITS;
    end else begin
      // credits of the eigenvector stream
      vec_credits <= vec_credits + {{(CREDIT_W - 1) {1'b0}}, jdma_vec_credit} -
          ((pair_start && seq_state == ST_SCALE) ? (seq_two ? 4'd2 : 4'd1) : 4'd0);

      // one pair or bubble at a time, its slots on consecutive cycles
      if (pair_start || bubble_start) begin
        iss_active <= 1'b1;
        iss_bubble <= bubble_start;
        iss_slot <= 2'd1;
        iss_p <= cand_p;
        iss_q <= cand_q;
        iss_cp <= cand_cp;
        iss_cq <= cand_cq;
        iss_s <= cand_s;
      end else if (iss_active) begin
        iss_slot <= iss_slot + 2'd1;
        if (slot_end) begin
          iss_active <= 1'b0;
          if (!iss_bubble) begin
            iss_index <= iss_index + 1'b1;
          end
          // a sweep step with more than one pair ends with its bubble
          if (iss_bubble || iss_index == pass_count - 1'b1) begin
            iss_pass_end <= pass_last;
          end
        end
      end

      if (iss_pass_end) begin
        iss_pass_end <= 1'b0;
        iss_index <= {DIM_W{1'b0}};
        iss_bubble <= 1'b0;
        case (seq_state)
          ST_FIRST: begin
            seq_state <= ST_SWEEP;
            seq_mode  <= UST_JMODE_SWEEP;
          end
          ST_SWEEP: begin
            rt_iss_par <= ~rt_iss_par;
            if (sweep_last_step) begin
              iss_step <= {DIM_W{1'b0}};
              jseq_sweeps_run <= iss_sweep;
              jseq_rotations <= res_last_count;
              jseq_ratio <= res_last_ratio;
              jseq_converged <= (res_last_count == {ROT_W{1'b0}});
              if (sweep_stop) begin
                seq_state <= ST_DRAIN;
              end else begin
                iss_sweep <= iss_sweep + 1'b1;
              end
            end else begin
              iss_step <= iss_step + 1'b1;
            end
          end
          ST_NORM: begin
            seq_state <= ST_SIGMA;
          end
          default: begin
            seq_state <= ST_IDLE;
          end
        endcase
      end

      case (seq_state)
        ST_DRAIN: begin
          if (jrot_idle && res_outstanding == {(ROT_W + 1) {1'b0}} && !jseq_op_valid) begin
            seq_state <= ST_NORM;
            seq_mode  <= UST_JMODE_NORM;
          end
        end
        ST_SIGMA: begin
          if (sig_count == jctl_job_m) begin
            seq_state <= ST_RANK;
          end
        end
        ST_RANK: begin
          if (jout_done) begin
            seq_state <= ST_VEC;
          end
        end
        ST_VEC: begin
          if (jdma_vec_start) begin
            seq_state <= ST_SCALE;
            seq_mode <= UST_JMODE_SCALE;
            vec_credits <= CREDITS;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // results of the rotation unit
  wire res_step_end = jang_rot_valid && ({2'b00, jang_rot_pair} == seq_pairs - 1'b1);
  wire res_sweep_end = res_step_end && (res_step == seq_steps - 1'b1);
  wire [ROT_W-1:0] res_count_next = res_count + {{(ROT_W - 1) {1'b0}}, jang_rot_apply};
  wire [UST_WIDE_W-1:0] res_ratio_next = (jang_rot_ratio > res_ratio) ? jang_rot_ratio : res_ratio;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid[0] <= {PAIRS{1'b0}};
      rt_valid[1] <= {PAIRS{1'b0}};
      rt_res_par <= 1'b0;
      res_step <= {DIM_W{1'b0}};
      res_count <= {ROT_W{1'b0}};
      res_ratio <= {UST_WIDE_W{1'b0}};
      res_last_count <= {ROT_W{1'b0}};
      res_last_ratio <= {UST_WIDE_W{1'b0}};
      res_outstanding <= {(ROT_W + 1) {1'b0}};
    end else if (jctl_run_start) begin
      rt_valid[0] <= {PAIRS{1'b0}};
      rt_valid[1] <= {PAIRS{1'b0}};
      rt_res_par <= 1'b0;
      res_step <= {DIM_W{1'b0}};
      res_count <= {ROT_W{1'b0}};
      res_ratio <= {UST_WIDE_W{1'b0}};
      res_last_count <= {ROT_W{1'b0}};
      res_last_ratio <= {UST_WIDE_W{1'b0}};
      res_outstanding <= {(ROT_W + 1) {1'b0}};
    end else begin
      res_outstanding <= res_outstanding + {{ROT_W{1'b0}}, jrot_gram_valid} -
          {{ROT_W{1'b0}}, jang_rot_valid};
      if (pair_start && seq_state == ST_SWEEP) begin
        rt_valid[rt_iss_par][iss_pair] <= 1'b0;
      end
      if (jang_rot_valid) begin
        rt_valid[rt_res_par][jang_rot_pair] <= 1'b1;
        res_count <= res_count_next;
        res_ratio <= res_ratio_next;
      end
      if (res_step_end) begin
        rt_res_par <= ~rt_res_par;
        res_step   <= res_step + 1'b1;
      end
      if (res_sweep_end) begin
        res_step <= {DIM_W{1'b0}};
        res_count <= {ROT_W{1'b0}};
        res_ratio <= {UST_WIDE_W{1'b0}};
        res_last_count <= res_count_next;
        res_last_ratio <= res_ratio_next;
      end
    end
  end

  always @(posedge clk) begin
    if (jang_rot_valid) begin
      rt_c[{rt_res_par, jang_rot_pair}] <= jang_rot_c;
      rt_s[{rt_res_par, jang_rot_pair}] <= jang_rot_s;
    end
  end

  // scoreboard: set when a sweep pair issues, cleared by the write of its last slice
  wire sb_clear = jrot_mem_we && (jrot_mem_addr[0] == seq_two);
  wire [COL_W-1:0] sb_clear_col = jrot_mem_addr[UST_JEV_MADDR_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_busy <= {COLS{1'b0}};
    end else begin
      if (sb_clear) begin
        sb_busy[sb_clear_col] <= 1'b0;
      end
      if (pair_start && seq_state == ST_SWEEP) begin
        sb_busy[cand_p] <= 1'b1;
        sb_busy[cand_q] <= 1'b1;
      end
    end
  end

  // sigmas of the norm pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_count <= {DIM_W{1'b0}};
      jseq_rank_start <= 1'b0;
    end else begin
      jseq_rank_start <= (seq_state == ST_SIGMA) && (sig_count == jctl_job_m);
      if (jctl_run_start || seq_state == ST_DRAIN) begin
        sig_count <= {DIM_W{1'b0}};
      end else if (jang_sig_valid) begin
        sig_count <= sig_count + 1'b1;
      end
    end
  end

endmodule
