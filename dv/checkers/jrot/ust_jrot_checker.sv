module ust_jrot_checker (
    input logic clk,
    input logic rst_n,
    input logic [6:0] jctl_job_m,
    input logic jseq_op_valid,
    input logic jseq_op_bubble,
    input logic jseq_op_side,
    input logic jseq_op_slice,
    input logic [4:0] jseq_op_pair,
    input logic [1:0] jseq_op_mode,
    input logic jrot_gram_valid,
    input logic [4:0] jrot_gram_pair,
    input logic jrot_norm_valid,
    input logic jrot_mem_we,
    input logic jrot_vec_valid
);

  localparam logic [1:0] MODE_FIRST = 2'd0;
  localparam logic [1:0] MODE_NORM = 2'd2;

  wire [6:0] pairs = (jctl_job_m + 7'd1) >> 1;
  wire pass_first_op = jseq_op_valid && !jseq_op_bubble && !jseq_op_side && !jseq_op_slice &&
      jseq_op_pair == 5'd0;

  // Gram requests come for pairs 0 to P-1 of each step in turn
  logic [4:0] expected;
  logic seen_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected   <= '0;
      seen_first <= 1'b0;
    end else begin
      if (pass_first_op && jseq_op_mode == MODE_FIRST) begin
        expected   <= '0;
        seen_first <= 1'b1;
      end else if (jrot_gram_valid) begin
        expected <= ({2'b00, jrot_gram_pair} == pairs - 7'd1) ? 5'd0 : jrot_gram_pair + 5'd1;
      end
    end
  end

  a_gram_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrot_gram_valid && seen_first |-> jrot_gram_pair == expected)
  else $error("ust_jrot: Gram of pair %0d where %0d was due", jrot_gram_pair, expected);

  a_step_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_first_op && jseq_op_mode == MODE_NORM && seen_first |-> expected == 5'd0)
  else $error("ust_jrot: norm pass starts with pair %0d of a step still owed a Gram", expected);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(jrot_gram_valid && jrot_norm_valid))
  else $error("ust_jrot: rotation and norm request in one cycle");

  a_no_write_and_vector :
  assert property (@(posedge clk) disable iff (!rst_n) !(jrot_mem_we && jrot_vec_valid))
  else $error("ust_jrot: write back during the scale pass");

endmodule
