module ust_jseq_formal (
    clk,
    jctl_run_start,
    jctl_job_m,
    jctl_job_sweeps,
    jang_rot_valid,
    jang_rot_pair,
    jang_rot_apply,
    jang_rot_ratio,
    jang_sig_valid,
    jrot_gram_valid,
    jrot_mem_we,
    jrot_mem_addr,
    jrot_idle,
    jout_done,
    jout_bout,
    jout_order,
    jdma_vec_start,
    jdma_vec_credit
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"

  localparam COLS = UST_JEV_COLS;
  localparam PAIRS = UST_JEV_PAIRS;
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
  input jctl_run_start;
  input [UST_JEV_DIM_W-1:0] jctl_job_m;
  input [UST_JEV_SWEEP_W-1:0] jctl_job_sweeps;
  input jang_rot_valid;
  input [UST_JEV_PAIR_W-1:0] jang_rot_pair;
  input jang_rot_apply;
  input [UST_WIDE_W-1:0] jang_rot_ratio;
  input jang_sig_valid;
  input jrot_gram_valid;
  input jrot_mem_we;
  input [UST_JEV_MADDR_W-1:0] jrot_mem_addr;
  input jrot_idle;
  input jout_done;
  input [UST_JEV_DIM_W-1:0] jout_bout;
  input [UST_JEV_ORDER_W-1:0] jout_order;
  input jdma_vec_start;
  input jdma_vec_credit;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire jseq_mem_re;
  wire [UST_JEV_MADDR_W-1:0] jseq_mem_addr;
  wire jseq_op_valid;
  wire jseq_op_bubble;
  wire jseq_op_side;
  wire jseq_op_slice;
  wire jseq_op_last;
  wire [UST_JEV_COL_W-1:0] jseq_op_col;
  wire [UST_JEV_PAIR_W-1:0] jseq_op_pair;
  wire [1:0] jseq_op_mode;

  ust_jseq dut (
      .clk(clk),
      .rst_n(rst_n),
      .jctl_run_start(jctl_run_start),
      .jctl_job_m(jctl_job_m),
      .jctl_job_sweeps(jctl_job_sweeps),
      .jang_rot_valid(jang_rot_valid),
      .jang_rot_pair(jang_rot_pair),
      .jang_rot_apply(jang_rot_apply),
      .jang_rot_c({UST_WIDE_W{1'b0}}),
      .jang_rot_s({UST_CWIDE_W{1'b0}}),
      .jang_rot_ratio(jang_rot_ratio),
      .jang_sig_valid(jang_sig_valid),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_idle(jrot_idle),
      .jout_done(jout_done),
      .jout_bout(jout_bout),
      .jout_order(jout_order),
      .jout_inv({UST_JEV_LIST_W{1'b0}}),
      .jdma_vec_start(jdma_vec_start),
      .jdma_vec_credit(jdma_vec_credit),
      .jseq_mem_re(jseq_mem_re),
      .jseq_mem_addr(jseq_mem_addr),
      .jseq_op_valid(jseq_op_valid),
      .jseq_op_bubble(jseq_op_bubble),
      .jseq_op_side(jseq_op_side),
      .jseq_op_slice(jseq_op_slice),
      .jseq_op_last(jseq_op_last),
      .jseq_op_col(jseq_op_col),
      .jseq_op_pair(jseq_op_pair),
      .jseq_op_mode(jseq_op_mode),
      .jseq_op_cp(),
      .jseq_op_cq(),
      .jseq_op_s(),
      .jseq_sweeps_run(),
      .jseq_rotations(),
      .jseq_ratio(),
      .jseq_converged(),
      .jseq_rank_start()
  );

  // slices read by a sweep pair and not yet written back, as the bound checker keeps them
  reg [127:0] pending;
  wire sweep_read = jseq_op_valid && !jseq_op_bubble && jseq_op_mode == UST_JMODE_SWEEP;
  wire pair_issue = sweep_read && !jseq_op_side && !jseq_op_slice;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= 0;
    end else begin
      if (jrot_mem_we) pending[jrot_mem_addr] <= 1'b0;
      if (sweep_read) pending[jseq_mem_addr] <= 1'b1;
    end
  end

  // Rotations returned less pairs issued, per pair since the start of the job. The count stops
  // at three, which only ever counts fewer returns than there were, so a pass holds for the
  // checker's exact counts too.
  reg [1:0] credit[0:PAIRS-1];
  integer i;

  always @(posedge clk) begin
    for (i = 0; i < PAIRS; i = i + 1) begin
      if (!rst_n || jctl_run_start) begin
        credit[i] <= 2'd0;
      end else begin
        credit[i] <= credit[i] +
            ((jang_rot_valid && jang_rot_pair == i && credit[i] != 2'd3) ? 2'd1 : 2'd0) -
            ((pair_issue && jseq_op_pair == i) ? 2'd1 : 2'd0);
      end
    end
  end

  // job shape, held while a job runs
  reg started;
  reg [UST_JEV_DIM_W-1:0] m_q;
  reg [UST_JEV_SWEEP_W-1:0] sweeps_q;

  always @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (jctl_run_start) started <= 1'b1;
    m_q <= jctl_job_m;
    sweeps_q <= jctl_job_sweeps;
  end

  // The rotation unit writes back only slices read by a sweep pair, and a column's slice 0
  // before its slice 1, because its lanes and write path keep the order of the reads. It is
  // idle only with no write owed. Results of the angle unit name a pair of the build.
  always @(*) begin
    if (rst_n) begin
      m_run : assume (!jctl_run_start || dut.seq_state == ST_IDLE);
      m_m : assume (jctl_job_m >= 2 && jctl_job_m <= UST_JEV_M_MAX);
      m_hold : assume (dut.seq_state == ST_IDLE || (jctl_job_m == m_q && jctl_job_sweeps == sweeps_q));
      m_write : assume (!jrot_mem_we || pending[jrot_mem_addr]);
      m_write_order : assume (!(jrot_mem_we && jrot_mem_addr[0]) || !pending[jrot_mem_addr-1'b1]);
      m_idle : assume (!jrot_idle || pending == 0);
      m_pair : assume (!jang_rot_valid || jang_rot_pair < PAIRS);
    end
  end

  // arrangement position k: top[k] for k below PAIRS, bottom[k - PAIRS] above
  function [UST_JEV_COL_W-1:0] place;
    input integer k;
    begin
      place = (k < PAIRS) ? dut.seq_top[k] : dut.seq_bottom[k-PAIRS];
    end
  endfunction

  // slot k of the pair in issue: column p or q, slice k[1]
  function [UST_JEV_MADDR_W-1:0] slot_addr;
    input [1:0] k;
    begin
      slot_addr = {k[0] ? dut.iss_q : dut.iss_p, k[1]};
    end
  endfunction

  wire sweeping = dut.seq_state == ST_SWEEP || dut.seq_state == ST_DRAIN;
  wire [1:0] last_slot = dut.seq_two ? 2'd3 : 2'd1;
  wire issuing = dut.iss_active && !dut.iss_bubble && dut.seq_state == ST_SWEEP;

  always @(posedge clk) begin
    if (rst_n) begin
      // no read of a slice with a write in flight, and a read only with its operation
      a_no_read_in_flight : assert (!jseq_mem_re || !pending[jseq_mem_addr]);
      a_read_with_op : assert (!jseq_mem_re || (jseq_op_valid && !jseq_op_bubble));
      // a sweep pair issues only with a rotation returned for it and not yet used
      a_rotation_ready : assert (!pair_issue || credit[jseq_op_pair] != 2'd0);

`ifndef FORMAL_NO_HELPERS
      // only sweeps leave writes owed
      a_h_range : assert (pending[127:2*COLS] == 0);
      a_h_clean : assert (sweeping || pending == 0);
      a_h_op_mode : assert (!jseq_op_valid || jseq_op_mode == dut.seq_mode);
      a_h_mode : assert (!sweeping || dut.seq_mode == UST_JMODE_SWEEP);
      a_h_first : assert (dut.seq_state != ST_FIRST || dut.seq_mode == UST_JMODE_FIRST);
      a_h_norm : assert (!(dut.seq_state >= ST_NORM && dut.seq_state <= ST_VEC) ||
                         dut.seq_mode == UST_JMODE_NORM);
      a_h_scale : assert (dut.seq_state != ST_SCALE || dut.seq_mode == UST_JMODE_SCALE);
      a_h_state : assert (dut.seq_state <= ST_SCALE);
      a_h_idle : assert (started || (dut.seq_state == ST_IDLE && !jseq_op_valid && !dut.iss_active));
      a_h_slot : assert (!dut.iss_active || (dut.iss_slot != 2'd0 && dut.iss_slot <= last_slot));
      a_h_pass : assert (!dut.iss_active || dut.in_pass);
      a_h_pq : assert (!issuing || (dut.iss_p != dut.iss_q && dut.iss_p < COLS && dut.iss_q < COLS));
      a_h_read_pair : assert (!sweep_read || jseq_op_pair < PAIRS);
`endif
    end
  end

`ifndef FORMAL_NO_HELPERS
  genvar g;
  genvar h;
  generate
    // a slice owed a write keeps its column marked
    for (g = 0; g < COLS; g = g + 1) begin : g_col
      always @(posedge clk) begin
        if (rst_n) begin
          a_h_busy0 : assert (!pending[2*g] || dut.sb_busy[g]);
          a_h_busy1 : assert (!pending[2*g+1] || dut.sb_busy[g]);
          a_h_slice : assert (dut.seq_two || !pending[2*g+1]);
        end
      end
    end

    // the arrangement is a permutation of the columns
    for (g = 0; g < 2 * PAIRS; g = g + 1) begin : g_place
      always @(posedge clk) begin
        if (rst_n && started) a_h_place : assert (place(g) < COLS);
      end
      for (h = g + 1; h < 2 * PAIRS; h = h + 1) begin : g_other
        always @(posedge clk) begin
          if (rst_n && started) a_h_perm : assert (place(g) != place(h));
        end
      end
    end

    // the slots of the pair in issue are still unread, each other than the read in flight
    for (g = 1; g < 4; g = g + 1) begin : g_slot
      wire left = issuing && g >= dut.iss_slot && g <= last_slot;
      always @(posedge clk) begin
        if (rst_n) begin
          a_h_unread : assert (!left || !pending[slot_addr(g)]);
          a_h_unique : assert (!left || !jseq_mem_re || slot_addr(g) != jseq_mem_addr);
        end
      end
    end

    // each pair's count covers its table entries and an issue in flight
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      wire [2:0] owed = dut.rt_valid[0][g] + dut.rt_valid[1][g] + (pair_issue && jseq_op_pair == g);
      always @(posedge clk) begin
        if (rst_n) a_h_credit : assert (credit[g] >= owed);
      end
    end
  endgenerate
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      c_held : cover (dut.seq_state == ST_SWEEP && !dut.iss_active && dut.pairs_left &&
                      dut.rt_valid[dut.rt_iss_par][dut.iss_pair] && !dut.cand_ready);
      c_wait : cover (dut.seq_state == ST_SWEEP && !dut.iss_active && dut.pairs_left &&
                      !dut.rt_valid[dut.rt_iss_par][dut.iss_pair] && pending != 0);
      c_two : cover (pair_issue && dut.seq_two);
    end
  end

endmodule
