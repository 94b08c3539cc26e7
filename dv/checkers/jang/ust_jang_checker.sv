module ust_jang_checker (
    input logic clk,
    input logic rst_n,
    input logic jrot_gram_valid,
    input logic [4:0] jrot_gram_pair,
    input logic jrot_norm_valid,
    input logic [5:0] jrot_norm_col,
    input logic jang_rot_valid,
    input logic [4:0] jang_rot_pair,
    input logic jang_rot_apply,
    input logic [31:0] jang_rot_c,
    input logic [63:0] jang_rot_s,
    input logic jang_sig_valid,
    input logic [5:0] jang_sig_col
);

  // every result comes back within this many cycles of its request
  localparam int RESULT_BOUND = 64;
  localparam int DEPTH = 128;
  localparam logic [31:0] WIDE_ONE = 32'h3f80_0000;

  // requests in flight, oldest first
  logic kind_q[DEPTH];
  logic [5:0] tag_q[DEPTH];
  int unsigned issue_q[DEPTH];
  int unsigned head;
  int unsigned tail;
  int unsigned cycle;
  logic result_valid;
  logic result_kind;
  logic [5:0] result_tag;
  logic empty;

  assign result_valid = jang_rot_valid || jang_sig_valid;
  assign result_kind = jang_sig_valid;
  assign result_tag = jang_sig_valid ? jang_sig_col : {1'b0, jang_rot_pair};
  assign empty = (head == tail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= 0;
      tail  <= 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (jrot_gram_valid || jrot_norm_valid) begin
        kind_q[tail%DEPTH] <= jrot_norm_valid;
        tag_q[tail%DEPTH] <= jrot_norm_valid ? jrot_norm_col : {1'b0, jrot_gram_pair};
        issue_q[tail%DEPTH] <= cycle;
        tail <= tail + 1;
      end
      if (result_valid && !empty) head <= head + 1;
    end
  end

  // one kind of request a cycle, and one kind of result
  assert property (@(posedge clk) disable iff (!rst_n) !(jrot_gram_valid && jrot_norm_valid))
  else $error("ust_jang: a rotation and a norm request in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(jang_rot_valid && jang_sig_valid))
  else $error("ust_jang: a rotation and a norm result in one cycle");

  // exactly one result per request, in request order
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !empty)
  else $error("ust_jang: a result without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !empty |-> result_kind == kind_q[head%DEPTH] &&
        result_tag == tag_q[head%DEPTH])
  else $error("ust_jang: result out of request order");

  assert property (@(posedge clk) disable iff (!rst_n)
    !empty |-> cycle - issue_q[head%DEPTH] <= RESULT_BOUND)
  else $error("ust_jang: a request got no result within %0d cycles", RESULT_BOUND);

  assert property (@(posedge clk) disable iff (!rst_n) tail - head < DEPTH)
  else $error("ust_jang: more requests in flight than the checker holds");

  // a rotation that is not applied is exactly the identity
  assert property (@(posedge clk) disable iff (!rst_n)
    jang_rot_valid && !jang_rot_apply |-> jang_rot_c == WIDE_ONE && jang_rot_s == 64'd0)
  else $error("ust_jang: an unapplied rotation is not the identity");

endmodule
