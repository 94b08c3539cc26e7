module ust_jseq_checker (
    input logic clk,
    input logic rst_n,
    input logic jctl_run_start,
    input logic jang_rot_valid,
    input logic [4:0] jang_rot_pair,
    input logic jrot_mem_we,
    input logic [6:0] jrot_mem_addr,
    input logic jdma_vec_start,
    input logic jdma_vec_credit,
    input logic jseq_mem_re,
    input logic [6:0] jseq_mem_addr,
    input logic jseq_op_valid,
    input logic jseq_op_bubble,
    input logic jseq_op_side,
    input logic jseq_op_slice,
    input logic [4:0] jseq_op_pair,
    input logic [1:0] jseq_op_mode,
    input logic rt_entry_valid
);

  localparam logic [1:0] MODE_SWEEP = 2'd1;
  localparam logic [1:0] MODE_SCALE = 2'd3;
  localparam int CREDITS = 4;

  // slices read by a sweep pass and not yet written back
  logic [127:0] pending;
  wire sweep_read = jseq_op_valid && !jseq_op_bubble && jseq_op_mode == MODE_SWEEP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (jrot_mem_we) pending[jrot_mem_addr] <= 1'b0;
      if (sweep_read) pending[jseq_mem_addr] <= 1'b1;
    end
  end

  a_no_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) jseq_mem_re |-> !pending[jseq_mem_addr])
  else $error("ust_jseq: read of slice %0d with a write in flight", jseq_mem_addr);

  a_read_with_op :
  assert property (@(posedge clk) disable iff (!rst_n) jseq_mem_re |-> jseq_op_valid && !jseq_op_bubble)
  else $error("ust_jseq: read without an operation");

  // the k-th issue of pair i in the sweeps uses the k-th rotation returned for pair i
  logic [15:0] returned[32];
  logic [15:0] issued[32];
  wire pair_issue = sweep_read && !jseq_op_side && !jseq_op_slice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 32; i++) begin
        returned[i] <= '0;
        issued[i]   <= '0;
      end
    end else if (jctl_run_start) begin
      for (int i = 0; i < 32; i++) begin
        returned[i] <= '0;
        issued[i]   <= '0;
      end
    end else begin
      if (jang_rot_valid) returned[jang_rot_pair] <= returned[jang_rot_pair] + 1'b1;
      if (pair_issue) issued[jseq_op_pair] <= issued[jseq_op_pair] + 1'b1;
    end
  end

  a_rotation_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_issue |-> returned[jseq_op_pair] > issued[jseq_op_pair])
  else $error("ust_jseq: pair %0d issued before its rotation returned", jseq_op_pair);

  a_table_free :
  assert property (@(posedge clk) disable iff (!rst_n) jang_rot_valid |-> !rt_entry_valid)
  else $error("ust_jseq: rotation of pair %0d overwrites one not yet used", jang_rot_pair);

  // eigenvector slices issued and not yet returned by a credit
  int unsigned outstanding;
  wire scale_slice = jseq_op_valid && jseq_op_mode == MODE_SCALE && !jseq_op_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else if (jdma_vec_start) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + (scale_slice ? 1 : 0) - (jdma_vec_credit ? 1 : 0);
    end
  end

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= CREDITS)
  else $error("ust_jseq: %0d eigenvector slices outstanding", outstanding);

endmodule
