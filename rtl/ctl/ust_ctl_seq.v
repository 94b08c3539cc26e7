module ust_ctl_seq (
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
    seq_check_start,
    seq_promote,
    seq_fetch_busy,
    desc_check_done,
    desc_reason,
    desc_tag,
    desc_warm,
    desc_h_addr,
    desc_load_m,
    desc_load_n,
    desc_vin_addr,
    desc_vout_addr,
    desc_rec_addr,
    desc_rec_aligned,
    ctl_job_iters,
    desc_thr_set,
    ctl_phase,
    ctl_dma_rd_start,
    ctl_dma_rd_cmd,
    ctl_dma_rd_addr,
    ctl_dma_rd_buf,
    ctl_dma_rd_rows,
    ctl_dma_rd_cols,
    ctl_dma_wr_start,
    ctl_dma_wr_cmd,
    ctl_dma_wr_addr,
    ctl_dma_wr_buf,
    ctl_dma_record,
    ctl_dma_wr_rows,
    ctl_dma_wr_cols,
    ctl_job_m,
    ctl_job_l,
    dma_rd_done,
    dma_rd_err,
    dma_wr_done,
    dma_wr_err,
    ctl_mem_vexp_clear,
    ctl_mem_vexp_buf,
    ctl_mac_start,
    ctl_mac_op,
    ctl_mac_hbuf,
    ctl_mac_vbuf,
    ctl_mac_scale,
    mac_done,
    ctl_user_start,
    ctl_user_iter,
    user_done,
    user_wsr,
    user_guard_fail,
    user_converged,
    user_numeric,
    ctl_pwr_start,
    ctl_pwr_scale_start,
    ctl_pwr_scale_force,
    pwr_done,
    pwr_mu,
    pwr_mu0_infeasible,
    pwr_search_fail,
    pwr_scale_done,
    pwr_scale_run,
    pwr_scale,
    pwr_scale_second,
    pwr_scale_split
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  `include "ust_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam Q_ADDR_W = 26;
  localparam ALIGN_W = 6;
  localparam TAG_W = 16;
  localparam STW_W = 22;
  localparam COMP_W = TAG_W + STW_W;
  localparam REC_W = UST_REC_WORDS * 32;
  localparam REASON_W = 8;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam WSR_SLOTS = 8;
  localparam WSR_IDX_W = 3;

  localparam STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_BEGIN = 5'd1;
  localparam [STATE_W-1:0] ST_LOAD_V_REQ = 5'd2;
  localparam [STATE_W-1:0] ST_LOAD_V = 5'd3;
  localparam [STATE_W-1:0] ST_MF_CLR = 5'd4;
  localparam [STATE_W-1:0] ST_MF = 5'd5;
  localparam [STATE_W-1:0] ST_MEAS_CLR = 5'd6;
  localparam [STATE_W-1:0] ST_MEAS = 5'd7;
  localparam [STATE_W-1:0] ST_SCHK = 5'd8;
  localparam [STATE_W-1:0] ST_SCL_CLR = 5'd9;
  localparam [STATE_W-1:0] ST_SCL = 5'd10;
  localparam [STATE_W-1:0] ST_HV = 5'd11;
  localparam [STATE_W-1:0] ST_G = 5'd12;
  localparam [STATE_W-1:0] ST_GRAM = 5'd13;
  localparam [STATE_W-1:0] ST_SRCH = 5'd14;
  localparam [STATE_W-1:0] ST_VX_CLR = 5'd15;
  localparam [STATE_W-1:0] ST_VX = 5'd16;
  localparam [STATE_W-1:0] ST_STORE_REQ = 5'd17;
  localparam [STATE_W-1:0] ST_STORE = 5'd18;
  localparam [STATE_W-1:0] ST_REC_REQ = 5'd19;
  localparam [STATE_W-1:0] ST_REC = 5'd20;
  localparam [STATE_W-1:0] ST_RETIRE = 5'd21;

  // descriptor fetch and H load of the job ahead
  localparam FSTATE_W = 3;
  localparam [FSTATE_W-1:0] F_IDLE = 3'd0;
  localparam [FSTATE_W-1:0] F_DESC = 3'd1;
  localparam [FSTATE_W-1:0] F_CHECK = 3'd2;
  localparam [FSTATE_W-1:0] F_LOAD_REQ = 3'd3;
  localparam [FSTATE_W-1:0] F_LOAD = 3'd4;
  localparam [FSTATE_W-1:0] F_HOLD = 3'd5;

  localparam V_BUF_START = 1'b0;

  // LOAD_H takes M and N from the low record word, not from the job context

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
  output seq_check_start;
  output seq_promote;
  output seq_fetch_busy;
  input desc_check_done;
  input [REASON_W-1:0] desc_reason;
  input [TAG_W-1:0] desc_tag;
  input desc_warm;
  input [ADDR_W-1:0] desc_h_addr;
  input [UST_DIM_W-1:0] desc_load_m;
  input [UST_DIM_W-1:0] desc_load_n;
  input [ADDR_W-1:0] desc_vin_addr;
  input [ADDR_W-1:0] desc_vout_addr;
  input [ADDR_W-1:0] desc_rec_addr;
  input desc_rec_aligned;
  input [UST_ITER_W-1:0] ctl_job_iters;
  input desc_thr_set;
  output [3:0] ctl_phase;
  output ctl_dma_rd_start;
  output [2:0] ctl_dma_rd_cmd;
  output [ADDR_W-1:0] ctl_dma_rd_addr;
  output ctl_dma_rd_buf;
  output [UST_DIM_W-1:0] ctl_dma_rd_rows;
  output [UST_DIM_W-1:0] ctl_dma_rd_cols;
  output ctl_dma_wr_start;
  output [2:0] ctl_dma_wr_cmd;
  output [ADDR_W-1:0] ctl_dma_wr_addr;
  output ctl_dma_wr_buf;
  output [REC_W-1:0] ctl_dma_record;
  output [UST_DIM_W-1:0] ctl_dma_wr_rows;
  output [UST_DIM_W-1:0] ctl_dma_wr_cols;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_l;
  input dma_rd_done;
  input dma_rd_err;
  input dma_wr_done;
  input dma_wr_err;
  output ctl_mem_vexp_clear;
  output ctl_mem_vexp_buf;
  output ctl_mac_start;
  output [2:0] ctl_mac_op;
  output ctl_mac_hbuf;
  output ctl_mac_vbuf;
  output [UST_WIDE_W-1:0] ctl_mac_scale;
  input mac_done;
  output ctl_user_start;
  output [UST_ITER_W-1:0] ctl_user_iter;
  input user_done;
  input [UST_WIDE_W-1:0] user_wsr;
  input user_guard_fail;
  input user_converged;
  input user_numeric;
  output ctl_pwr_start;
  output ctl_pwr_scale_start;
  output ctl_pwr_scale_force;
  input pwr_done;
  input [UST_WIDE_W-1:0] pwr_mu;
  input pwr_mu0_infeasible;
  input pwr_search_fail;
  input pwr_scale_done;
  input pwr_scale_run;
  input [UST_WIDE_W-1:0] pwr_scale;
  input [UST_WIDE_W-1:0] pwr_scale_second;
  input pwr_scale_split;

  reg [STATE_W-1:0] state;
  reg [FSTATE_W-1:0] fstate;

  // command registers
  reg dma_start_q;
  reg [2:0] dma_cmd_q;
  reg [ADDR_W-1:0] dma_addr_q;
  reg dma_buf_q;
  reg [UST_DIM_W-1:0] load_m_q;
  reg [UST_DIM_W-1:0] load_n_q;
  reg wr_start_q;
  reg [2:0] wr_cmd_q;
  reg [ADDR_W-1:0] wr_addr_q;
  reg wr_buf_q;
  reg vexp_clear_q;
  reg vexp_buf_q;
  reg mac_start_q;
  reg [2:0] mac_op_q;
  reg mac_vbuf_q;
  reg [UST_WIDE_W-1:0] mac_scale_q;
  reg [UST_WIDE_W-1:0] scale_second_q;
  reg scale_split_q;
  reg user_start_q;
  reg [UST_ITER_W-1:0] user_iter_q;
  reg pwr_start_q;
  reg pwr_scale_start_q;
  reg pwr_scale_force_q;

  // dma ownership
  reg dma_busy;
  reg dma_fetch_owned;
  reg run_reads_done;

  // job ahead
  reg [3:0] ahead_code;
  reg [REASON_W-1:0] ahead_reason;
  reg ahead_hbuf;
  reg run_hbuf;

  // job state
  reg in_start;
  reg [UST_ITER_W-1:0] iter;
  reg cur_buf;
  reg work_buf;
  reg store_buf;
  reg start_cur;
  reg start_prev;
  reg emit_start;
  reg mac_seen;
  reg user_seen;
  reg user_guard_q;
  reg user_conv_q;
  reg [3:0] job_code;
  reg [REASON_W-1:0] job_reason;
  reg write_err;
  reg [3:0] wsr_count;
  reg flag_numeric;
  reg flag_nonmono;
  reg flag_converged;
  reg flag_mu0_infeasible;
  reg flag_search_fail;

  // job values
  reg [UST_WIDE_W-1:0] user_wsr_q;
  reg [UST_WIDE_W-1:0] mu_cur;
  reg [UST_WIDE_W-1:0] mu_prev;
  reg [UST_WIDE_W-1:0] mu_new;
  reg [UST_WIDE_W-1:0] emit_mu;
  reg [UST_WIDE_W-1:0] wsr[0:WSR_SLOTS-1];

  // read arbitration, one command at a time
  wire dma_free = ~dma_busy | dma_rd_done;
  wire run_req = (state == ST_LOAD_V_REQ);
  wire fetch_desc_req = (fstate == F_IDLE) & reg_enable & ~q_empty;
  wire fetch_req = fetch_desc_req | (fstate == F_LOAD_REQ);
  wire run_grant = run_req & dma_free;
  // The fetch reads for the next job only once the running job has no read left to make, which
  // keeps the reads in job order. It also waits out the cycle of dma_rd_done, which keeps the
  // queue pop off the DMA's done path.
  wire fetch_open = (state == ST_IDLE) | run_reads_done;
  wire fetch_grant = fetch_req & ~dma_busy & fetch_open;
  wire run_done = dma_rd_done & ~dma_fetch_owned;
  wire fetch_done = dma_rd_done & dma_fetch_owned;
  wire fetch_hbuf = ~run_hbuf;

  // writes come from the running job alone, one at a time
  wire wr_grant = (state == ST_STORE_REQ) | (state == ST_REC_REQ);

  // events
  wire promote = (fstate == F_HOLD) & (state == ST_IDLE);
  wire desc_ok = (fstate == F_DESC) & fetch_done & ~dma_rd_err;
  wire hv_eval = (state == ST_HV) & mac_seen & user_seen;
  wire iter_first = (iter == {{(UST_ITER_W - 1) {1'b0}}, 1'b1});
  wire iter_last = (iter == ctl_job_iters);
  wire hv_guard = hv_eval & user_guard_q & ~iter_first;
  wire hv_conv = hv_eval & ~hv_guard & user_conv_q & ~iter_first & desc_thr_set;
  wire srch_done = (state == ST_SRCH) & pwr_done;
  wire srch_fail = srch_done & pwr_search_fail;
  wire schk_done = (state == ST_SCHK) & pwr_scale_done;
  wire scale_end = (schk_done & ~pwr_scale_run) | ((state == ST_SCL) & mac_done & ~scale_split_q);
  wire mu_new_nonzero = |mu_new[EXP_LSB+:UST_EXP_W];
  wire [WSR_IDX_W-1:0] wsr_slot = iter[WSR_IDX_W-1:0] - 1'b1;
  wire retire = (state == ST_RETIRE) & ~comp_full;

  // fetch of the job ahead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fstate <= F_IDLE;
      ahead_code <= UST_ST_OK;
      ahead_reason <= {REASON_W{1'b0}};
      ahead_hbuf <= 1'b0;
      run_hbuf <= 1'b0;
    end else begin
      case (fstate)
        F_IDLE: begin
          if (fetch_grant) begin
            ahead_code <= UST_ST_OK;
            ahead_reason <= {REASON_W{1'b0}};
            ahead_hbuf <= fetch_hbuf;
            fstate <= F_DESC;
          end
        end

        F_DESC: begin
          if (fetch_done) begin
            if (dma_rd_err) begin
              ahead_code <= UST_ST_DESC_ERROR;
              fstate <= F_HOLD;
            end else begin
              fstate <= F_CHECK;
            end
          end
        end

        F_CHECK: begin
          if (desc_check_done) begin
            if (desc_reason != {REASON_W{1'b0}}) begin
              ahead_code <= UST_ST_REJECTED;
              ahead_reason <= desc_reason;
              fstate <= F_HOLD;
            end else begin
              fstate <= F_LOAD_REQ;
            end
          end
        end

        F_LOAD_REQ: begin
          if (fetch_grant) fstate <= F_LOAD;
        end

        F_LOAD: begin
          if (fetch_done) begin
            if (dma_rd_err) ahead_code <= UST_ST_READ_ERROR;
            fstate <= F_HOLD;
          end
        end

        F_HOLD: begin
          if (promote) begin
            if (ahead_code == UST_ST_OK) run_hbuf <= ahead_hbuf;
            fstate <= F_IDLE;
          end
        end

        default: fstate <= F_IDLE;
      endcase
    end
  end

  // command issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_start_q <= 1'b0;
      dma_cmd_q <= UST_DCMD_DESC;
      dma_buf_q <= 1'b0;
      dma_busy <= 1'b0;
      dma_fetch_owned <= 1'b0;
    end else begin
      dma_start_q <= run_grant | fetch_grant;
      if (run_grant | fetch_grant) dma_busy <= 1'b1;
      else if (dma_rd_done) dma_busy <= 1'b0;
      if (run_grant) begin
        dma_fetch_owned <= 1'b0;
        dma_cmd_q <= UST_DCMD_LOAD_V;
        dma_buf_q <= V_BUF_START;
      end else if (fetch_grant) begin
        dma_fetch_owned <= 1'b1;
        if (fstate == F_IDLE) begin
          dma_cmd_q <= UST_DCMD_DESC;
        end else begin
          dma_cmd_q <= UST_DCMD_LOAD_H;
          dma_buf_q <= fetch_hbuf;
        end
      end
    end
  end

  // reads of the running job, none left after its LOAD_V or when it needs none
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_reads_done <= 1'b0;
    else if (promote) run_reads_done <= 1'b0;
    else if (state == ST_BEGIN) run_reads_done <= (job_code != UST_ST_OK) | ~desc_warm;
    else if (run_done) run_reads_done <= 1'b1;
  end

  always @(posedge clk) begin
    if (run_grant) begin
      dma_addr_q <= desc_vin_addr;
    end else if (fetch_grant) begin
      dma_addr_q <= (fstate == F_IDLE) ? {q_head, {ALIGN_W{1'b0}}} : desc_h_addr;
      load_m_q   <= desc_load_m;
      load_n_q   <= desc_load_n;
    end
    if (wr_grant) wr_addr_q <= (state == ST_STORE_REQ) ? desc_vout_addr : desc_rec_addr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_start_q <= 1'b0;
      wr_cmd_q <= UST_DCMD_STORE_V;
      wr_buf_q <= 1'b0;
    end else begin
      wr_start_q <= wr_grant;
      if (wr_grant) begin
        wr_cmd_q <= (state == ST_STORE_REQ) ? UST_DCMD_STORE_V : UST_DCMD_RECORD;
        wr_buf_q <= store_buf;
      end
    end
  end

  // running job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      vexp_clear_q <= 1'b0;
      vexp_buf_q <= 1'b0;
      mac_start_q <= 1'b0;
      mac_op_q <= UST_MOP_HV;
      mac_vbuf_q <= 1'b0;
      user_start_q <= 1'b0;
      user_iter_q <= {UST_ITER_W{1'b0}};
      pwr_start_q <= 1'b0;
      pwr_scale_start_q <= 1'b0;
      pwr_scale_force_q <= 1'b0;
      scale_split_q <= 1'b0;
      in_start <= 1'b0;
      iter <= {UST_ITER_W{1'b0}};
      cur_buf <= 1'b0;
      work_buf <= 1'b0;
      store_buf <= 1'b0;
      start_cur <= 1'b0;
      start_prev <= 1'b0;
      emit_start <= 1'b0;
      mac_seen <= 1'b0;
      user_seen <= 1'b0;
      user_guard_q <= 1'b0;
      user_conv_q <= 1'b0;
      job_code <= UST_ST_OK;
      job_reason <= {REASON_W{1'b0}};
      write_err <= 1'b0;
      wsr_count <= 4'd0;
      flag_numeric <= 1'b0;
      flag_nonmono <= 1'b0;
      flag_converged <= 1'b0;
      flag_mu0_infeasible <= 1'b0;
      flag_search_fail <= 1'b0;
    end else begin
      vexp_clear_q <= 1'b0;
      mac_start_q <= 1'b0;
      user_start_q <= 1'b0;
      pwr_start_q <= 1'b0;
      pwr_scale_start_q <= 1'b0;

      if (user_done) begin
        user_seen <= 1'b1;
        user_guard_q <= user_guard_fail;
        user_conv_q <= user_converged;
        if (user_numeric) flag_numeric <= 1'b1;
      end
      if (mac_done) mac_seen <= 1'b1;

      case (state)
        ST_IDLE: begin
          if (promote) begin
            job_code <= ahead_code;
            job_reason <= ahead_reason;
            write_err <= 1'b0;
            wsr_count <= 4'd0;
            flag_numeric <= 1'b0;
            flag_nonmono <= 1'b0;
            flag_converged <= 1'b0;
            flag_mu0_infeasible <= 1'b0;
            flag_search_fail <= 1'b0;
            emit_start <= 1'b0;
            in_start <= 1'b1;
            state <= ST_BEGIN;
          end
        end

        // the job context is valid from here on
        ST_BEGIN: begin
          case (job_code)
            UST_ST_OK: begin
              vexp_clear_q <= 1'b1;
              vexp_buf_q <= V_BUF_START;
              work_buf <= V_BUF_START;
              state <= desc_warm ? ST_LOAD_V_REQ : ST_MF_CLR;
            end
            UST_ST_REJECTED: state <= desc_rec_aligned ? ST_REC_REQ : ST_RETIRE;
            UST_ST_READ_ERROR: state <= ST_REC_REQ;
            default: state <= ST_RETIRE;
          endcase
        end

        ST_LOAD_V_REQ: begin
          if (run_grant) state <= ST_LOAD_V;
        end

        ST_LOAD_V: begin
          if (run_done) begin
            if (dma_rd_err) begin
              job_code <= UST_ST_READ_ERROR;
              state <= ST_REC_REQ;
            end else begin
              vexp_clear_q <= 1'b1;
              vexp_buf_q <= V_BUF_START;
              state <= ST_MEAS_CLR;
            end
          end
        end

        // start precoder
        ST_MF_CLR: begin
          mac_start_q <= 1'b1;
          mac_op_q <= UST_MOP_MF;
          mac_vbuf_q <= V_BUF_START;
          state <= ST_MF;
        end

        ST_MF: begin
          if (mac_done) begin
            pwr_scale_start_q <= 1'b1;
            pwr_scale_force_q <= 1'b1;
            state <= ST_SCHK;
          end
        end

        ST_MEAS_CLR: begin
          mac_start_q <= 1'b1;
          mac_op_q <= UST_MOP_SCALE;
          mac_vbuf_q <= V_BUF_START;
          state <= ST_MEAS;
        end

        ST_MEAS: begin
          if (mac_done) begin
            pwr_scale_start_q <= 1'b1;
            pwr_scale_force_q <= 1'b0;
            state <= ST_SCHK;
          end
        end

        // scale check and pass
        ST_SCHK: begin
          if (pwr_scale_done && pwr_scale_run) begin
            vexp_clear_q <= 1'b1;
            vexp_buf_q <= work_buf;
            scale_split_q <= pwr_scale_split;
            state <= ST_SCL_CLR;
          end
        end

        ST_SCL_CLR: begin
          mac_start_q <= 1'b1;
          mac_op_q <= UST_MOP_RESCALE;
          mac_vbuf_q <= work_buf;
          state <= ST_SCL;
        end

        // a split factor runs a second pass over the same buffer, and the last pass ends
        // through scale_end below
        ST_SCL: begin
          if (mac_done && scale_split_q) begin
            vexp_clear_q <= 1'b1;
            vexp_buf_q <= work_buf;
            scale_split_q <= 1'b0;
            state <= ST_SCL_CLR;
          end
        end

        // iterations
        ST_HV: begin
          if (hv_eval) begin
            if (hv_guard) begin
              flag_nonmono <= 1'b1;
              wsr_count <= iter - 1'b1;
              emit_start <= start_prev;
              store_buf <= ~cur_buf;
              state <= ST_STORE_REQ;
            end else if (hv_conv) begin
              flag_converged <= 1'b1;
              wsr_count <= iter;
              emit_start <= start_cur;
              store_buf <= cur_buf;
              state <= ST_STORE_REQ;
            end else begin
              wsr_count <= iter;
              mac_start_q <= 1'b1;
              mac_op_q <= UST_MOP_G;
              state <= ST_G;
            end
          end
        end

        ST_G: begin
          if (mac_done) begin
            mac_start_q <= 1'b1;
            mac_op_q <= UST_MOP_GRAM;
            state <= ST_GRAM;
          end
        end

        ST_GRAM: begin
          if (mac_done) begin
            pwr_start_q <= 1'b1;
            state <= ST_SRCH;
          end
        end

        ST_SRCH: begin
          if (pwr_done) begin
            if (pwr_mu0_infeasible) flag_mu0_infeasible <= 1'b1;
            if (pwr_search_fail) begin
              flag_search_fail <= 1'b1;
              emit_start <= start_cur;
              store_buf <= cur_buf;
              state <= ST_STORE_REQ;
            end else begin
              vexp_clear_q <= 1'b1;
              vexp_buf_q <= ~cur_buf;
              work_buf <= ~cur_buf;
              state <= ST_VX_CLR;
            end
          end
        end

        ST_VX_CLR: begin
          mac_start_q <= 1'b1;
          mac_op_q <= UST_MOP_VX;
          mac_vbuf_q <= work_buf;
          state <= ST_VX;
        end

        ST_VX: begin
          if (mac_done) begin
            pwr_scale_start_q <= 1'b1;
            pwr_scale_force_q <= mu_new_nonzero;
            state <= ST_SCHK;
          end
        end

        // write-back and retirement
        ST_STORE_REQ: begin
          if (wr_grant) state <= ST_STORE;
        end

        ST_STORE: begin
          if (dma_wr_done) begin
            if (dma_wr_err) write_err <= 1'b1;
            state <= ST_REC_REQ;
          end
        end

        ST_REC_REQ: begin
          if (wr_grant) state <= ST_REC;
        end

        ST_REC: begin
          if (dma_wr_done) begin
            if (dma_wr_err) write_err <= 1'b1;
            state <= ST_RETIRE;
          end
        end

        ST_RETIRE: begin
          if (retire) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase

      // end of a scale check, with or without a pass
      if (scale_end) begin
        in_start <= 1'b0;
        cur_buf <= work_buf;
        start_cur <= in_start;
        start_prev <= start_cur;
        if (in_start || !iter_last) begin
          iter <= in_start ? {{(UST_ITER_W - 1) {1'b0}}, 1'b1} : iter + 1'b1;
          user_iter_q <= in_start ? {{(UST_ITER_W - 1) {1'b0}}, 1'b1} : iter + 1'b1;
          mac_start_q <= 1'b1;
          mac_op_q <= UST_MOP_HV;
          mac_vbuf_q <= work_buf;
          user_start_q <= 1'b1;
          mac_seen <= 1'b0;
          user_seen <= 1'b0;
          state <= ST_HV;
        end else begin
          emit_start <= 1'b0;
          store_buf <= work_buf;
          state <= ST_STORE_REQ;
        end
      end
    end
  end

  // job values
  integer w;
  always @(posedge clk) begin
    if (promote) begin
      for (w = 0; w < WSR_SLOTS; w = w + 1) wsr[w] <= UST_WIDE_ZERO;
      emit_mu <= UST_WIDE_ZERO;
    end
    if (user_done) user_wsr_q <= user_wsr;
    if (hv_eval && !hv_guard) wsr[wsr_slot] <= user_wsr_q;
    if (hv_guard) emit_mu <= mu_prev;
    if (hv_conv || srch_fail) emit_mu <= mu_cur;
    if (srch_done) mu_new <= pwr_mu;

    if (state == ST_MEAS_CLR) mac_scale_q <= UST_WIDE_ONE;
    if (schk_done && pwr_scale_run) begin
      mac_scale_q <= pwr_scale;
      scale_second_q <= pwr_scale_second;
    end
    if (state == ST_SCL && mac_done && scale_split_q) mac_scale_q <= scale_second_q;

    if (scale_end) begin
      mu_prev <= mu_cur;
      mu_cur  <= in_start ? UST_WIDE_ZERO : mu_new;
      if (!in_start && iter_last) emit_mu <= mu_new;
    end
  end

  // status word and record
  wire [3:0] status_code = write_err ? UST_ST_WRITE_ERROR : job_code;
  wire [REASON_W-1:0] status_reason = write_err ? {REASON_W{1'b0}} : job_reason;
  wire [31:0] status_word = {
    10'd0,
    flag_search_fail,
    emit_start,
    flag_mu0_infeasible,
    flag_converged,
    flag_nonmono,
    flag_numeric,
    status_reason,
    4'd0,
    status_code
  };
  wire [TAG_W-1:0] comp_tag = (job_code == UST_ST_DESC_ERROR) ? {TAG_W{1'b0}} : desc_tag;

  // matrix sizes of the command: H of the job being loaded, V of the running job
  wire dma_load_h = dma_cmd_q == UST_DCMD_LOAD_H;
  assign ctl_dma_rd_rows = dma_load_h ? load_n_q : ctl_job_l;
  assign ctl_dma_rd_cols = dma_load_h ? load_m_q : ctl_job_m;
  assign ctl_dma_wr_rows = ctl_job_l;
  assign ctl_dma_wr_cols = ctl_job_m;
  wire [31:0] record_word0 = status_word;

  assign ctl_dma_record = {
    128'd0,
    wsr[7],
    wsr[6],
    wsr[5],
    wsr[4],
    wsr[3],
    wsr[2],
    wsr[1],
    wsr[0],
    28'd0,
    wsr_count,
    emit_start ? UST_WIDE_ZERO : emit_mu,
    16'd0,
    desc_tag,
    record_word0
  };

  assign seq_q_pop = fetch_grant & (fstate == F_IDLE);
  assign seq_comp_push = retire;
  assign seq_comp_data = {comp_tag, status_word[STW_W-1:0]};
  assign seq_busy = (state != ST_IDLE) | (fstate != F_IDLE);
  assign seq_check_start = desc_ok;
  assign seq_promote = promote;
  assign seq_fetch_busy = (fstate != F_IDLE);

  assign ctl_dma_rd_start = dma_start_q;
  assign ctl_dma_rd_cmd = dma_cmd_q;
  assign ctl_dma_rd_addr = dma_addr_q;
  assign ctl_dma_rd_buf = dma_buf_q;
  assign ctl_dma_wr_start = wr_start_q;
  assign ctl_dma_wr_cmd = wr_cmd_q;
  assign ctl_dma_wr_addr = wr_addr_q;
  assign ctl_dma_wr_buf = wr_buf_q;
  assign ctl_mem_vexp_clear = vexp_clear_q;
  assign ctl_mem_vexp_buf = vexp_buf_q;
  assign ctl_mac_start = mac_start_q;
  assign ctl_mac_op = mac_op_q;
  assign ctl_mac_hbuf = run_hbuf;
  assign ctl_mac_vbuf = mac_vbuf_q;
  assign ctl_mac_scale = mac_scale_q;
  assign ctl_user_start = user_start_q;
  assign ctl_user_iter = user_iter_q;
  assign ctl_pwr_start = pwr_start_q;
  assign ctl_pwr_scale_start = pwr_scale_start_q;
  assign ctl_pwr_scale_force = pwr_scale_force_q;

  // phase of the running job, or of the fetch while no job runs
  reg [3:0] phase;
  always @(*) begin
    case (state)
      ST_LOAD_V_REQ, ST_LOAD_V: phase = UST_PH_LOAD;
      ST_MF_CLR, ST_MF, ST_MEAS_CLR, ST_MEAS: phase = UST_PH_START;
      ST_SCHK, ST_SCL_CLR, ST_SCL: phase = in_start ? UST_PH_START : UST_PH_SCALE;
      ST_HV: phase = UST_PH_HV;
      ST_G: phase = UST_PH_G;
      ST_GRAM: phase = UST_PH_GRAM;
      ST_SRCH: phase = UST_PH_SEARCH;
      ST_VX_CLR, ST_VX: phase = UST_PH_VX;
      ST_STORE_REQ, ST_STORE: phase = UST_PH_STORE;
      ST_REC_REQ, ST_REC: phase = UST_PH_RECORD;
      default: begin
        case (fstate)
          F_DESC, F_CHECK: phase = UST_PH_DESC;
          F_LOAD_REQ, F_LOAD: phase = UST_PH_LOAD;
          default: phase = UST_PH_IDLE;
        endcase
      end
    endcase
  end
  assign ctl_phase = phase;

endmodule
