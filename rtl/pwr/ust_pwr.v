module ust_pwr (
    clk,
    rst_n,
    ctl_job_p,
    ctl_job_rounds,
    ctl_pwr_start,
    pwr_done,
    pwr_mu,
    pwr_mu0_infeasible,
    pwr_search_fail,
    pwr_x_slot,
    ctl_pwr_scale_start,
    ctl_pwr_scale_force,
    mac_pv,
    pwr_scale_done,
    pwr_scale_run,
    pwr_scale,
    pwr_chol_start,
    pwr_chol_slot,
    pwr_chol_mu,
    chol_ready,
    chol_done,
    chol_done_slot,
    chol_ynorm,
    chol_xnorm,
    chol_infeasible,
    chol_pivot_fail,
    chol_min_diag,
    chol_trace,
    chol_max_diag,
    chol_dnorm
);

  /* verilator lint_off UNUSEDPARAM */
  // only a few of the shared constants are used here
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = UST_WIDE_W;
  localparam SLOT_W = UST_SLOT_W;
  localparam SLOTS = UST_SLOTS;

  // scalar constants
  localparam [W-1:0] C_QUARTER = 32'h3e80_0000;
  localparam [W-1:0] C_HALF = 32'h3f00_0000;
  localparam [W-1:0] C_NEG_ONE = 32'hbf80_0000;
  localparam [W-1:0] C_2P16 = 32'h4780_0000;
  localparam [W-1:0] C_2M13 = 32'h3900_0000;
  localparam [W-1:0] C_2M14 = 32'h3880_0000;
  localparam [W-1:0] C_2M24 = 32'h3380_0000;

  localparam [1:0] UNIT_MUL = 2'd0;
  localparam [1:0] UNIT_ADD = 2'd1;
  localparam [1:0] UNIT_RSQ = 2'd2;

  // arithmetic steps of the bounds and the scale
  localparam [4:0] STEP_P16 = 5'd0;
  localparam [4:0] STEP_RP = 5'd1;
  localparam [4:0] STEP_INVP = 5'd2;
  localparam [4:0] STEP_DQ = 5'd3;
  localparam [4:0] STEP_HI1 = 5'd4;
  localparam [4:0] STEP_RATIO = 5'd5;
  localparam [4:0] STEP_RR = 5'd6;
  localparam [4:0] STEP_SQ = 5'd7;
  localparam [4:0] STEP_SUB1 = 5'd8;
  localparam [4:0] STEP_HI2 = 5'd9;
  localparam [4:0] STEP_DIFF = 5'd10;
  localparam [4:0] STEP_RX = 5'd11;
  localparam [4:0] STEP_RX2 = 5'd12;
  localparam [4:0] STEP_TAN = 5'd13;
  localparam [4:0] STEP_LO = 5'd14;
  localparam [4:0] STEP_RAISE = 5'd15;
  localparam [4:0] STEP_LOF = 5'd16;
  localparam [4:0] STEP_SCR = 5'd17;
  localparam [4:0] STEP_SCRP = 5'd18;
  localparam [4:0] STEP_SCX = 5'd19;
  localparam [4:0] STEP_SCS = 5'd20;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ARITH = 4'd1;
  localparam [3:0] ST_ARITH_WAIT = 4'd2;
  localparam [3:0] ST_PROBE0 = 4'd3;
  localparam [3:0] ST_PROBE0_WAIT = 4'd4;
  localparam [3:0] ST_CLAMP = 4'd5;
  localparam [3:0] ST_SPLIT = 4'd6;
  localparam [3:0] ST_PLACE = 4'd7;
  localparam [3:0] ST_ROUND = 4'd8;
  localparam [3:0] ST_DECIDE = 4'd9;
  localparam [3:0] ST_FINAL = 4'd10;
  localparam [3:0] ST_FINAL_WAIT = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;
  localparam [3:0] ST_SCALE_DONE = 4'd13;

  localparam [1:0] EV_IDLE = 2'd0;
  localparam [1:0] EV_MUL = 2'd1;
  localparam [1:0] EV_ADD = 2'd2;

  input clk;
  input rst_n;
  input [W-1:0] ctl_job_p;
  input [3:0] ctl_job_rounds;
  input ctl_pwr_start;
  output reg pwr_done;
  output reg [W-1:0] pwr_mu;
  output reg pwr_mu0_infeasible;
  output reg pwr_search_fail;
  output reg [SLOT_W-1:0] pwr_x_slot;
  input ctl_pwr_scale_start;
  input ctl_pwr_scale_force;
  input [W-1:0] mac_pv;
  output reg pwr_scale_done;
  output reg pwr_scale_run;
  output reg [W-1:0] pwr_scale;
  output pwr_chol_start;
  output [SLOT_W-1:0] pwr_chol_slot;
  output [W-1:0] pwr_chol_mu;
  input chol_ready;
  input chol_done;
  input [SLOT_W-1:0] chol_done_slot;
  input [W-1:0] chol_ynorm;
  input [W-1:0] chol_xnorm;
  input chol_infeasible;
  input chol_pivot_fail;
  input [W-1:0] chol_min_diag;
  input [W-1:0] chol_trace;
  input [W-1:0] chol_max_diag;
  input [W-1:0] chol_dnorm;

  // a < b on wide patterns, zero of either sign equal to zero
  function wide_lt;
    input [W-1:0] a;
    input [W-1:0] b;
    reg a_zero;
    reg b_zero;
    reg a_neg;
    reg b_neg;
    reg [W-2:0] a_mag;
    reg [W-2:0] b_mag;
    begin
      a_zero = (a[W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});
      b_zero = (b[W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});
      a_neg  = a[W-1] & ~a_zero;
      b_neg  = b[W-1] & ~b_zero;
      a_mag  = a_zero ? {(W - 1) {1'b0}} : a[W-2:0];
      b_mag  = b_zero ? {(W - 1) {1'b0}} : b[W-2:0];
      if (a_neg != b_neg) wide_lt = a_neg;
      else if (a_neg) wide_lt = (a_mag > b_mag);
      else wide_lt = (a_mag < b_mag);
    end
  endfunction

  function wide_sat;
    input [UST_EXP_W-1:0] exponent;
    begin
      wide_sat = (exponent == {UST_EXP_W{1'b1}});
    end
  endfunction

  function wide_pos;
    input [W-1:0] x;
    begin
      wide_pos = ~x[W-1] & (x[W-2:UST_WIDE_FRAC_W] != {UST_EXP_W{1'b0}});
    end
  endfunction

  // q-th of three probe slots, stepping over the incumbent
  function [SLOT_W-1:0] probe_slot;
    input [1:0] index;
    input inc_valid;
    input [SLOT_W-1:0] inc;
    begin
      if (inc_valid && index >= inc) probe_slot = index + 1'b1;
      else probe_slot = index;
    end
  endfunction

  localparam [SLOT_W-1:0] SPARE_SLOT = {SLOT_W{1'b1}};

  reg [3:0] pwr_state;
  reg [4:0] pwr_step;
  reg [3:0] pwr_round;
  reg pwr_scale_go;
  reg pwr_mu_zero;

  // scalars
  reg [W-1:0] pwr_p16;
  reg [W-1:0] pwr_rp;
  reg [W-1:0] pwr_invp;
  reg [W-1:0] pwr_t1;
  reg [W-1:0] pwr_t2;
  reg [W-1:0] pwr_p0;
  reg [W-1:0] pwr_x0;
  reg [W-1:0] pwr_trace;
  reg [W-1:0] pwr_max_diag;
  reg [W-1:0] pwr_min_diag;
  reg [W-1:0] pwr_dnorm;
  reg [W-1:0] pwr_pv;
  reg pwr_feas0;
  reg pwr_pivot0;

  // bracket on wide patterns
  reg [W-1:0] pwr_lo;
  reg [W-1:0] pwr_hi;
  reg pwr_hi_initial;
  reg pwr_inc_valid;
  reg [W+1:0] pwr_span;
  reg [W-1:0] pwr_probe_mu[1:3];
  reg [SLOT_W-1:0] pwr_probe_slot[1:3];
  reg [1:0] pwr_issued;

  // probe slots
  reg [W-1:0] slot_mu[0:SLOTS-1];
  reg [W-1:0] slot_ynorm[0:SLOTS-1];
  reg [W-1:0] slot_xnorm[0:SLOTS-1];
  reg [SLOTS-1:0] slot_inf;
  reg [SLOTS-1:0] slot_pend;
  reg [SLOTS-1:0] slot_eval;
  reg [SLOTS-1:0] slot_ok;

  // shared arithmetic
  reg ar_busy;
  reg [1:0] ar_unit_s1;
  reg [W-1:0] ar_a_s1;
  reg [W-1:0] ar_b_s1;
  reg [3:0] ar_count;
  wire [W-1:0] mul_y;
  wire [W-1:0] add_y;
  wire [W-1:0] rsq_y;
  wire ar_ack = ar_busy && (ar_count == 4'd0);
  wire [W-1:0] ar_y = (ar_unit_s1 == UNIT_MUL) ? mul_y : (ar_unit_s1 == UNIT_ADD) ? add_y : rsq_y;

  ust_fp_mul u_mul (
      .clk(clk),
      .a  (ar_a_s1),
      .b  (ar_b_s1),
      .y  (mul_y)
  );

  ust_fp_add u_add (
      .clk(clk),
      .a  (ar_a_s1),
      .b  (ar_b_s1),
      .y  (add_y)
  );

  ust_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (ar_a_s1),
      .y  (rsq_y)
  );

  // step operands
  reg [  1:0] step_unit;
  reg [W-1:0] step_a;
  reg [W-1:0] step_b;

  always @(*) begin
    step_unit = UNIT_MUL;
    step_a = pwr_t1;
    step_b = pwr_t2;
    case (pwr_step)
      STEP_P16: begin
        step_a = ctl_job_p;
        step_b = C_2P16;
      end
      STEP_RP: begin
        step_unit = UNIT_RSQ;
        step_a = ctl_job_p;
      end
      STEP_INVP: begin
        step_a = pwr_rp;
        step_b = pwr_rp;
      end
      STEP_DQ: begin
        step_a = pwr_dnorm;
        step_b = pwr_invp;
      end
      STEP_HI1: begin
        step_b = C_QUARTER;
      end
      STEP_RATIO: begin
        step_a = pwr_p0;
        step_b = pwr_invp;
      end
      STEP_RR: begin
        step_unit = UNIT_RSQ;
      end
      STEP_SQ: begin
        step_a = pwr_t1;
        step_b = pwr_t2;
      end
      STEP_TAN: begin
        step_a = pwr_t1;
        step_b = pwr_t2;
      end
      STEP_SUB1: begin
        step_unit = UNIT_ADD;
        step_b = C_NEG_ONE;
      end
      STEP_HI2: begin
        step_a = pwr_trace;
        step_b = pwr_t1;
      end
      STEP_DIFF: begin
        step_unit = UNIT_ADD;
        step_a = pwr_p0;
        step_b = {~ctl_job_p[W-1], ctl_job_p[W-2:0]};
      end
      STEP_RX: begin
        step_unit = UNIT_RSQ;
        step_a = pwr_x0;
      end
      STEP_RX2: begin
        step_a = pwr_t2;
      end
      STEP_LO: begin
        step_b = C_HALF;
      end
      STEP_RAISE: begin
        step_a = pwr_max_diag;
        step_b = C_2M13;
      end
      STEP_LOF: begin
        step_a = pwr_pivot0 ? pwr_min_diag : pwr_trace;
        step_b = pwr_pivot0 ? C_2M14 : C_2M24;
      end
      STEP_SCR: begin
        step_unit = UNIT_RSQ;
        step_a = pwr_pv;
      end
      STEP_SCRP: begin
        step_unit = UNIT_RSQ;
        step_a = ctl_job_p;
      end
      STEP_SCX: begin
        step_a = ctl_job_p;
        step_b = pwr_t1;
      end
      default: begin
        step_unit = UNIT_MUL;
      end
    endcase
  end

  // probe evaluation, p = ||Y||^2 - mu ||X||^2
  reg [1:0] ev_state;
  reg [SLOT_W-1:0] ev_slot;
  reg [SLOT_W-1:0] ev_pick;

  always @(*) begin
    casez (slot_pend)
      4'b???1: ev_pick = 2'd0;
      4'b??10: ev_pick = 2'd1;
      4'b?100: ev_pick = 2'd2;
      default: ev_pick = 2'd3;
    endcase
  end

  wire ev_start = (ev_state == EV_IDLE) && (slot_pend != {SLOTS{1'b0}}) && !ar_busy;
  wire ev_add = (ev_state == EV_MUL) && ar_ack;
  wire ev_finish = (ev_state == EV_ADD) && ar_ack;
  wire [W-1:0] ev_ynorm = slot_ynorm[ev_slot];
  wire [W-1:0] ev_p = add_y;
  wire ev_feasible = !slot_inf[ev_slot] && !wide_sat(
      ev_p[W-2:UST_WIDE_FRAC_W]
  ) && !wide_lt(
      pwr_p16, ev_ynorm
  );
  wire ev_ok = ev_feasible && !wide_lt(ctl_job_p, ev_p);

  wire step_start = (pwr_state == ST_ARITH) && (ev_state == EV_IDLE) && !ar_busy && !ev_start;
  wire step_ack = (pwr_state == ST_ARITH_WAIT) && ar_ack;

  // probe issue
  wire round_issue = (pwr_state == ST_ROUND) && (pwr_issued != 2'd3);
  wire final_issue = (pwr_state == ST_FINAL) && pwr_hi_initial;
  wire probe0_issue = (pwr_state == ST_PROBE0);
  wire [1:0] round_q = pwr_issued + 2'd1;
  wire [SLOT_W-1:0] pwr_final_slot = probe_slot(2'd0, pwr_inc_valid, pwr_x_slot);

  assign pwr_chol_start = chol_ready && (round_issue || final_issue || probe0_issue);
  assign pwr_chol_slot = round_issue ? pwr_probe_slot[round_q] : final_issue ? pwr_final_slot :
      {SLOT_W{1'b0}};
  assign pwr_chol_mu = round_issue ? pwr_probe_mu[round_q] : final_issue ? pwr_hi : {W{1'b0}};

  // round outcome
  wire [SLOT_W-1:0] slot_q1 = pwr_probe_slot[1];
  wire [SLOT_W-1:0] slot_q2 = pwr_probe_slot[2];
  wire [SLOT_W-1:0] slot_q3 = pwr_probe_slot[3];
  wire round_evaluated = slot_eval[slot_q1] && slot_eval[slot_q2] && slot_eval[slot_q3];
  /* verilator lint_off UNUSEDSIGNAL */
  // the two low bits fall away in the quarter
  wire [W+1:0] span_three = pwr_span + {pwr_span[W:0], 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state <= ST_IDLE;
      pwr_step <= STEP_P16;
      pwr_round <= 4'd0;
      pwr_scale_go <= 1'b0;
      pwr_mu_zero <= 1'b0;
      pwr_issued <= 2'd0;
      pwr_hi_initial <= 1'b0;
      pwr_inc_valid <= 1'b0;
      pwr_feas0 <= 1'b0;
      pwr_pivot0 <= 1'b0;
      pwr_done <= 1'b0;
      pwr_mu0_infeasible <= 1'b0;
      pwr_search_fail <= 1'b0;
      pwr_x_slot <= {SLOT_W{1'b0}};
      pwr_scale_done <= 1'b0;
      pwr_scale_run <= 1'b0;
      slot_pend <= {SLOTS{1'b0}};
      slot_eval <= {SLOTS{1'b0}};
      slot_ok <= {SLOTS{1'b0}};
      slot_inf <= {SLOTS{1'b0}};
      ev_state <= EV_IDLE;
      ev_slot <= {SLOT_W{1'b0}};
      ar_busy <= 1'b0;
      ar_count <= 4'd0;
      ar_unit_s1 <= UNIT_MUL;
    end else begin
      pwr_done <= 1'b0;
      pwr_scale_done <= 1'b0;

      // arithmetic engine
      if (ev_start) begin
        ar_busy <= 1'b1;
        ar_unit_s1 <= UNIT_MUL;
        ar_count <= UST_MUL_LAT;
      end else if (ev_add) begin
        ar_unit_s1 <= UNIT_ADD;
        ar_count   <= UST_ADD_LAT;
      end else if (step_start) begin
        ar_busy <= 1'b1;
        ar_unit_s1 <= step_unit;
        ar_count <= (step_unit == UNIT_MUL) ? UST_MUL_LAT : (step_unit == UNIT_ADD) ?
            UST_ADD_LAT : UST_RSQRT_LAT;
      end else if (ar_ack) begin
        ar_busy <= 1'b0;
      end else if (ar_busy) begin
        ar_count <= ar_count - 4'd1;
      end

      // slot bookkeeping
      if (pwr_chol_start) begin
        slot_eval[pwr_chol_slot] <= 1'b0;
      end
      if (chol_done) begin
        slot_pend[chol_done_slot] <= 1'b1;
        slot_inf[chol_done_slot]  <= chol_infeasible;
      end

      // evaluation
      case (ev_state)
        EV_IDLE: begin
          if (ev_start) begin
            ev_state <= EV_MUL;
            ev_slot <= ev_pick;
            slot_pend[ev_pick] <= 1'b0;
          end
        end
        EV_MUL: begin
          if (ev_add) ev_state <= EV_ADD;
        end
        default: begin
          if (ev_finish) begin
            ev_state <= EV_IDLE;
            slot_eval[ev_slot] <= 1'b1;
            slot_ok[ev_slot] <= ev_ok;
          end
        end
      endcase

      case (pwr_state)
        ST_IDLE: begin
          if (ctl_pwr_start) begin
            pwr_state <= ST_ARITH;
            pwr_step <= STEP_P16;
            pwr_mu_zero <= 1'b0;
            pwr_round <= 4'd0;
            pwr_mu0_infeasible <= 1'b0;
            pwr_search_fail <= 1'b0;
            pwr_inc_valid <= 1'b0;
            pwr_hi_initial <= 1'b1;
            slot_eval <= {SLOTS{1'b0}};
            // no incumbent yet, so name the one slot that probe 0 and the rounds leave alone
            pwr_x_slot <= SPARE_SLOT;
          end else if (ctl_pwr_scale_start) begin
            if (wide_pos(mac_pv) && (ctl_pwr_scale_force || wide_lt(ctl_job_p, mac_pv))) begin
              pwr_scale_go <= 1'b1;
              pwr_state <= ST_ARITH;
              pwr_step <= STEP_SCR;
            end else begin
              pwr_scale_go <= 1'b0;
              pwr_state <= ST_SCALE_DONE;
            end
          end
        end
        ST_ARITH: begin
          if (step_start) pwr_state <= ST_ARITH_WAIT;
        end
        ST_ARITH_WAIT: begin
          if (step_ack) begin
            pwr_state <= ST_ARITH;
            pwr_step  <= pwr_step + 5'd1;
            case (pwr_step)
              STEP_P16: pwr_state <= ST_PROBE0;
              STEP_HI1: pwr_step <= pwr_feas0 ? STEP_RATIO : STEP_RAISE;
              STEP_LO:  pwr_state <= ST_CLAMP;
              STEP_LOF: pwr_state <= ST_CLAMP;
              STEP_SCS: pwr_state <= ST_SCALE_DONE;
              default:  pwr_state <= ST_ARITH;
            endcase
          end
        end
        ST_PROBE0: begin
          if (pwr_chol_start) pwr_state <= ST_PROBE0_WAIT;
        end
        ST_PROBE0_WAIT: begin
          if (ev_finish) begin
            pwr_feas0 <= ev_feasible;
            if (ev_ok) begin
              pwr_mu_zero <= 1'b1;
              pwr_state   <= ST_DONE;
              pwr_x_slot  <= {SLOT_W{1'b0}};
            end else begin
              pwr_mu0_infeasible <= !ev_feasible;
              pwr_state <= ST_ARITH;
              pwr_step <= STEP_RP;
            end
          end
          if (chol_done) begin
            pwr_pivot0 <= chol_pivot_fail;
          end
        end
        ST_CLAMP: begin
          pwr_state <= ST_SPLIT;
        end
        ST_SPLIT: begin
          pwr_state <= ST_PLACE;
        end
        ST_PLACE: begin
          pwr_state  <= ST_ROUND;
          pwr_issued <= 2'd0;
        end
        ST_ROUND: begin
          if (pwr_chol_start) pwr_issued <= pwr_issued + 2'd1;
          if (pwr_issued == 2'd3 && round_evaluated) pwr_state <= ST_DECIDE;
        end
        ST_DECIDE: begin
          pwr_round <= pwr_round + 4'd1;
          if (slot_ok[slot_q1]) begin
            pwr_x_slot <= slot_q1;
          end else if (slot_ok[slot_q2]) begin
            pwr_x_slot <= slot_q2;
          end else if (slot_ok[slot_q3]) begin
            pwr_x_slot <= slot_q3;
          end
          if (slot_ok[slot_q1] || slot_ok[slot_q2] || slot_ok[slot_q3]) begin
            pwr_inc_valid  <= 1'b1;
            pwr_hi_initial <= 1'b0;
          end
          if (pwr_round + 4'd1 == ctl_job_rounds) begin
            pwr_state <= ST_FINAL;
          end else begin
            pwr_state <= ST_SPLIT;
          end
        end
        ST_FINAL: begin
          // the bracket's upper end already has its probe unless it is still the initial bound
          if (!pwr_hi_initial) begin
            pwr_state <= ST_DONE;
          end else if (pwr_chol_start) begin
            pwr_state <= ST_FINAL_WAIT;
          end
        end
        ST_FINAL_WAIT: begin
          if (ev_finish) begin
            pwr_state <= ST_DONE;
            pwr_x_slot <= pwr_final_slot;
            pwr_search_fail <= !ev_feasible;
          end
        end
        ST_DONE: begin
          pwr_state <= ST_IDLE;
          pwr_done  <= 1'b1;
        end
        ST_SCALE_DONE: begin
          pwr_state <= ST_IDLE;
          pwr_scale_done <= 1'b1;
          pwr_scale_run <= pwr_scale_go;
        end
        default: pwr_state <= ST_IDLE;
      endcase
    end
  end

  // operands, scalars and bracket
  integer slot_idx;

  always @(posedge clk) begin
    if (ev_start) begin
      ar_a_s1 <= slot_mu[ev_pick];
      ar_b_s1 <= slot_xnorm[ev_pick];
    end else if (ev_add) begin
      ar_a_s1 <= ev_ynorm;
      ar_b_s1 <= {~mul_y[W-1], mul_y[W-2:0]};
    end else if (step_start) begin
      ar_a_s1 <= step_a;
      ar_b_s1 <= step_b;
    end

    if (pwr_chol_start) begin
      slot_mu[pwr_chol_slot] <= pwr_chol_mu;
    end
    if (chol_done) begin
      slot_ynorm[chol_done_slot] <= chol_ynorm;
      slot_xnorm[chol_done_slot] <= chol_xnorm;
    end
    if (chol_done && pwr_state == ST_PROBE0_WAIT) begin
      pwr_trace <= chol_trace;
      pwr_max_diag <= chol_max_diag;
      pwr_min_diag <= chol_min_diag;
      pwr_dnorm <= chol_dnorm;
      pwr_x0 <= chol_xnorm;
    end
    if (ev_finish && pwr_state == ST_PROBE0_WAIT) begin
      pwr_p0 <= ev_p;
    end
    if (pwr_state == ST_IDLE && ctl_pwr_scale_start) begin
      pwr_pv <= mac_pv;
      pwr_scale <= UST_WIDE_ONE;
    end

    if (step_ack) begin
      case (pwr_step)
        STEP_P16:  pwr_p16 <= ar_y;
        STEP_RP:   pwr_rp <= ar_y;
        STEP_INVP: pwr_invp <= ar_y;
        STEP_HI1:  pwr_hi <= ar_y;
        STEP_HI2: begin
          if (wide_pos(ar_y) && wide_lt(ar_y, pwr_hi)) pwr_hi <= ar_y;
        end
        STEP_RAISE: begin
          if (wide_lt(pwr_hi, ar_y)) pwr_hi <= ar_y;
        end
        STEP_LO:   pwr_lo <= ar_y;
        STEP_LOF:  pwr_lo <= ar_y;
        STEP_RR:   pwr_t2 <= ar_y;
        STEP_RX:   pwr_t2 <= ar_y;
        STEP_RX2:  pwr_t2 <= ar_y;
        STEP_SCR:  pwr_t2 <= ar_y;
        STEP_SCS:  pwr_scale <= ar_y;
        default:   pwr_t1 <= ar_y;
      endcase
    end

    if (pwr_state == ST_CLAMP && wide_lt(pwr_hi, pwr_lo)) begin
      pwr_lo <= pwr_hi;
    end
    if (pwr_state == ST_DECIDE) begin
      if (slot_ok[slot_q1]) begin
        pwr_hi <= pwr_probe_mu[1];
      end else if (slot_ok[slot_q2]) begin
        pwr_lo <= pwr_probe_mu[1];
        pwr_hi <= pwr_probe_mu[2];
      end else if (slot_ok[slot_q3]) begin
        pwr_lo <= pwr_probe_mu[2];
        pwr_hi <= pwr_probe_mu[3];
      end else begin
        pwr_lo <= pwr_probe_mu[3];
      end
    end
    // the split runs every cycle, and the bracket holds still from SPLIT through the round
    pwr_span <= {2'b00, pwr_hi - pwr_lo};
    if (pwr_state == ST_PLACE) begin
      pwr_probe_mu[1] <= pwr_lo + pwr_span[W+1:2];
      pwr_probe_mu[2] <= pwr_lo + pwr_span[W:1];
      pwr_probe_mu[3] <= pwr_lo + span_three[W+1:2];
      for (slot_idx = 1; slot_idx <= 3; slot_idx = slot_idx + 1) begin
        pwr_probe_slot[slot_idx] <= probe_slot(slot_idx[1:0] - 2'd1, pwr_inc_valid, pwr_x_slot);
      end
    end

    if (pwr_state == ST_DONE) begin
      pwr_mu <= pwr_mu_zero ? {W{1'b0}} : pwr_hi;
    end
  end

endmodule
