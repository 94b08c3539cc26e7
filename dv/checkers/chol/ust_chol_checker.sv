module ust_chol_checker (
    input logic clk,
    input logic rst_n,
    input logic pwr_chol_start,
    input logic [1:0] pwr_chol_slot,
    input logic chol_ready,
    input logic chol_done,
    input logic [1:0] chol_done_slot,
    input logic [32*6+1:0] chol_results,
    input logic [1:0] pwr_x_slot,
    input logic mac_x_req,
    input logic chol_mem_req,
    input logic [2:0] chol_mem_region,
    input logic chol_mem_col,
    input logic [5:0] chol_mem_major,
    input logic [5:0] chol_mem_minor,
    input logic chol_d_req,
    input logic [3:0] chol_d_row,
    input logic chol_busy,
    input logic [1:0] chol_slot,
    input logic [4:0] chol_l,
    input logic chol_a_rd_en,
    input logic [3:0] chol_a_rd_addr,
    input logic chol_a_rd_op,
    input logic chol_a_wr_en,
    input logic [3:0] chol_a_wr_addr,
    input logic chol_x_rd_en,
    input logic [3:0] chol_x_rd_addr,
    input logic chol_x_rd_op,
    input logic chol_x_wr_en,
    input logic [3:0] chol_x_wr_addr,
    input logic [15:0] chol_a_busy,
    input logic [15:0] chol_x_busy,
    input logic chol_pf_push,
    input logic chol_pf_pop,
    input logic [3:0] chol_pf_count,
    input logic chol_sum_in_op,
    input logic chol_ld_v_s3,
    input logic chol_piv_r_valid,
    input logic chol_bs_v,
    input logic chol_sc_out_piv,
    input logic chol_sc_out_x,
    input logic [4:0] chol_sc_out_row,
    input logic chol_fwd_on,
    input logic chol_pa_pend,
    input logic chol_px_pend,
    input logic chol_xh_pend,
    input logic chol_norm_y_busy,
    input logic chol_norm_x_busy,
    input logic chol_out_next,
    input logic chol_bk_next,
    input logic chol_out_full,
    input logic [4:0] chol_out_row,
    input logic [4:0] chol_piv_r_row
);

  localparam int ROWS = 16;
  localparam int PF_DEPTH = 8;
  localparam int PROBE_LIMIT = 4000;
  localparam logic [2:0] RGN_GRAM = 3'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // start and done handshake
  logic outstanding;
  logic [1:0] started_slot;
  int unsigned age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      started_slot <= '0;
      age <= 0;
    end else if (pwr_chol_start && chol_ready) begin
      outstanding <= 1'b1;
      started_slot <= pwr_chol_slot;
      age <= 0;
    end else begin
      if (chol_done) outstanding <= 1'b0;
      if (outstanding) age <= age + 1;
    end
  end

  start_only_when_ready :
  assert property (pwr_chol_start |-> chol_ready);
  ready_low_while_busy :
  assert property (chol_busy |-> !chol_ready);
  done_one_cycle :
  assert property (chol_done |=> !chol_done);
  done_only_after_start :
  assert property (chol_done |-> outstanding);
  done_names_started_slot :
  assert property (chol_done |-> chol_done_slot == started_slot);
  probe_finishes :
  assert property (outstanding |-> age < PROBE_LIMIT);
  results_held :
  assert property (!chol_done |-> $stable(chol_results) && $stable(chol_done_slot));

  // a slot holds one probe or the incumbent named by pwr_x_slot, never both
  probe_not_in_incumbent :
  assert property (chol_busy |-> pwr_x_slot != chol_slot);
  x_read_not_of_probe :
  assert property (mac_x_req && chol_busy |-> pwr_x_slot != chol_slot);

  // read requests
  gram_row_read :
  assert property (chol_mem_req |->
      chol_busy && chol_mem_region == RGN_GRAM && !chol_mem_col && chol_mem_minor == 0 &&
      chol_mem_major < chol_l);
  d_row_read :
  assert property (chol_d_req |-> chol_busy && chol_d_row < chol_l && chol_mem_req);

  // Rows with a write on its way: set by a load request, a read-modify-write read or a finished
  // pivot or X row, cleared by the write that lands.
  logic [ROWS-1:0] a_pending;
  logic [ROWS-1:0] x_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pending <= '0;
      x_pending <= '0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        if ((chol_mem_req && chol_mem_major == row) || (chol_a_rd_en && chol_a_rd_op &&
                                                        chol_a_rd_addr == row)) begin
          a_pending[row] <= 1'b1;
        end else if (chol_a_wr_en && chol_a_wr_addr == row) begin
          a_pending[row] <= 1'b0;
        end
        if ((chol_x_rd_en && chol_x_rd_op && chol_x_rd_addr == row) ||
            ((chol_sc_out_piv || chol_sc_out_x) && chol_sc_out_row == row)) begin
          x_pending[row] <= 1'b1;
        end else if (chol_x_wr_en && chol_x_wr_addr == row) begin
          x_pending[row] <= 1'b0;
        end
      end
    end
  end

  a_read_after_write :
  assert property (chol_a_rd_en |-> !a_pending[chol_a_rd_addr]);
  x_read_after_write :
  assert property (chol_x_rd_en |-> !x_pending[chol_x_rd_addr]);
  a_no_read_during_write :
  assert property (chol_a_rd_en && chol_a_wr_en |-> chol_a_rd_addr != chol_a_wr_addr);
  x_no_read_during_write :
  assert property (chol_x_rd_en && chol_x_wr_en |-> chol_x_rd_addr != chol_x_wr_addr);
  a_board_covers :
  assert property ((a_pending & ~chol_a_busy) == '0);
  x_board_covers :
  assert property ((x_pending & ~chol_x_busy) == '0);
  writes_only_while_busy :
  assert property (chol_a_wr_en || chol_x_wr_en |-> chol_busy);

  // multiplier FIFO
  pf_no_overflow :
  assert property (chol_pf_push |-> chol_pf_count < PF_DEPTH || chol_pf_pop);
  pf_no_underflow :
  assert property (chol_pf_pop |-> chol_pf_count != 0);
  pf_empty_at_done :
  assert property (chol_done |-> chol_pf_count == 0);

  // shared datapath stages never meet, and held registers are free before they reload
  adder_one_source :
  assert property (!(chol_sum_in_op && chol_ld_v_s3));
  scaler_one_source :
  assert property (!(chol_piv_r_valid && chol_bs_v));
  pivot_after_last_target :
  assert property (chol_sc_out_piv |-> !chol_fwd_on);
  pivot_row_free :
  assert property (chol_sc_out_piv |-> !chol_pa_pend && !chol_px_pend && !chol_norm_y_busy);
  x_hold_free :
  assert property (chol_sc_out_x |-> !chol_xh_pend && !chol_norm_x_busy);
  // the unscaled pivot row is in place when its reciprocal square root arrives
  logic [4:0] vec0_row;

  always_ff @(posedge clk) begin
    if (chol_out_full) vec0_row <= chol_out_row;
  end

  pivot_row_in_place :
  assert property (chol_piv_r_valid |-> vec0_row == chol_piv_r_row);

  one_next_vector :
  assert property (chol_out_next |-> !chol_bk_next);

endmodule

bind ust_chol ust_chol_checker u_chol_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pwr_chol_start(pwr_chol_start),
    .pwr_chol_slot(pwr_chol_slot),
    .chol_ready(chol_ready),
    .chol_done(chol_done),
    .chol_done_slot(chol_done_slot),
    .chol_results({
      chol_ynorm,
      chol_xnorm,
      chol_min_diag,
      chol_trace,
      chol_max_diag,
      chol_dnorm,
      chol_infeasible,
      chol_pivot_fail
    }),
    .pwr_x_slot(pwr_x_slot),
    .mac_x_req(mac_x_req),
    .chol_mem_req(chol_mem_req),
    .chol_mem_region(chol_mem_region),
    .chol_mem_col(chol_mem_col),
    .chol_mem_major(chol_mem_major),
    .chol_mem_minor(chol_mem_minor),
    .chol_d_req(chol_d_req),
    .chol_d_row(chol_d_row),
    .chol_busy(chol_busy),
    .chol_slot(chol_slot),
    .chol_l(chol_l),
    .chol_a_rd_en(chol_a_rd_en),
    .chol_a_rd_addr(4'(chol_a_rd_addr)),
    .chol_a_rd_op(chol_a_rd_op),
    .chol_a_wr_en(chol_a_wr_en),
    .chol_a_wr_addr(4'(chol_a_wr_addr)),
    .chol_x_rd_en(chol_x_rd_en),
    .chol_x_rd_addr(4'(chol_x_rd_addr)),
    .chol_x_rd_op(chol_x_rd_op),
    .chol_x_wr_en(chol_x_wr_en),
    .chol_x_wr_addr(4'(chol_x_wr_addr)),
    .chol_a_busy(16'(chol_a_busy)),
    .chol_x_busy(16'(chol_x_busy)),
    .chol_pf_push(chol_pf_push),
    .chol_pf_pop(chol_pf_pop),
    .chol_pf_count(chol_pf_count),
    .chol_sum_in_op(chol_sum_in_op),
    .chol_ld_v_s3(chol_ld_v_s3),
    .chol_piv_r_valid(chol_piv_r_valid),
    .chol_bs_v(chol_bs_v),
    .chol_sc_out_piv(chol_sc_out_piv),
    .chol_sc_out_x(chol_sc_out_x),
    .chol_sc_out_row(chol_sc_out_row),
    .chol_fwd_on(chol_fwd_on),
    .chol_pa_pend(chol_pa_pend),
    .chol_px_pend(chol_px_pend),
    .chol_xh_pend(chol_xh_pend),
    .chol_norm_y_busy(chol_norm_y_busy),
    .chol_norm_x_busy(chol_norm_x_busy),
    .chol_out_next(chol_out_next),
    .chol_bk_next(chol_bk_next),
    .chol_out_full(chol_out_full),
    .chol_out_row(chol_out_row),
    .chol_piv_r_row(chol_piv_r_row)
);

// The scalar update of the next pivot reads |a'|^2 three cycles and the next
// diagonal six cycles after the reciprocal square root. Both must have landed
// since the previous pivot took them.
module ust_chol_pivot_checker (
    input logic clk,
    input logic rst_n,
    input logic piv_off_valid,
    input logic piv_next_valid,
    input logic piv_r_valid,
    input logic [4:0] piv_r_row,
    input logic [4:0] piv_rows
);

  localparam int OFF_LAT = 7;
  localparam int USE_OFF = 3;
  localparam int USE_NEXT = 6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic chain;
  logic [OFF_LAT:1] off_pipe;
  logic [USE_NEXT:1] chain_pipe;
  logic off_fresh;
  logic next_fresh;

  assign chain = piv_r_valid && (piv_r_row + 5'd1 != piv_rows);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_pipe   <= '0;
      chain_pipe <= '0;
      off_fresh  <= 1'b0;
      next_fresh <= 1'b0;
    end else begin
      off_pipe   <= {off_pipe[OFF_LAT-1:1], piv_off_valid};
      chain_pipe <= {chain_pipe[USE_NEXT-1:1], chain};
      if (off_pipe[OFF_LAT]) off_fresh <= 1'b1;
      else if (chain_pipe[USE_OFF]) off_fresh <= 1'b0;
      if (piv_next_valid) next_fresh <= 1'b1;
      else if (chain_pipe[USE_NEXT]) next_fresh <= 1'b0;
    end
  end

  off_landed_in_time :
  assert property (chain_pipe[USE_OFF] |-> off_fresh);
  next_landed_in_time :
  assert property (chain_pipe[USE_NEXT] |-> next_fresh);

endmodule

bind ust_chol_pivot ust_chol_pivot_checker u_pivot_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .piv_off_valid (piv_off_valid),
    .piv_next_valid(piv_next_valid),
    .piv_r_valid   (piv_r_valid),
    .piv_r_row     (piv_r_row),
    .piv_rows      (piv_rows)
);
