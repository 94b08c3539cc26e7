module ust_jout_checker (
    input logic clk,
    input logic rst_n,
    input logic jctl_run_start,
    input logic [6:0] jctl_job_m,
    input logic [6:0] jctl_job_bmax,
    input logic jout_done,
    input logic [6:0] jout_bout,
    input logic jout_rank_deficient,
    input logic [2047:0] jout_eig,
    input logic [511:0] jout_vexp,
    input logic [383:0] jout_order
);

  localparam int COLS = 64;

  logic permutation;
  logic falling;
  logic zero_past_m;
  logic vexp_past_bout;
  logic deficient;
  logic [COLS-1:0] seen;

  always_comb begin
    seen = '0;
    permutation = 1'b1;
    falling = 1'b1;
    zero_past_m = 1'b1;
    vexp_past_bout = 1'b1;
    for (int r = 0; r < COLS; r++) begin
      if (r < jctl_job_m) begin
        if ({1'b0, jout_order[6*r+:6]} >= jctl_job_m || seen[jout_order[6*r+:6]]) permutation = 1'b0;
        seen[jout_order[6*r+:6]] = 1'b1;
        // eigenvalues never rise along the ranks; equal ones keep the column order
        if (r + 1 < jctl_job_m) begin
          if (jout_eig[32*r+:32] < jout_eig[32*(r+1)+:32]) falling = 1'b0;
          if (jout_eig[32*r+:32] == jout_eig[32*(r+1)+:32] &&
              jout_order[6*r+:6] > jout_order[6*(r+1)+:6])
            falling = 1'b0;
        end
        if (jout_eig[32*r+31]) falling = 1'b0;
      end else if (jout_eig[32*r+:32] != 32'd0) begin
        zero_past_m = 1'b0;
      end
      if (r >= jout_bout && jout_vexp[8*r+:8] != 8'd0) vexp_past_bout = 1'b0;
    end
    deficient = (jout_bout != 0) && (jout_eig[32*(jout_bout-1)+:32] == 32'd0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) jout_done |-> permutation)
  else $error("ust_jout: the order is not a permutation of the columns");

  assert property (@(posedge clk) disable iff (!rst_n) jout_done |-> falling)
  else $error("ust_jout: the eigenvalues rise along the ranks");

  assert property (@(posedge clk) disable iff (!rst_n) jout_done |-> zero_past_m)
  else $error("ust_jout: an eigenvalue past M - 1 is not zero");

  assert property (@(posedge clk) disable iff (!rst_n)
    jout_done |-> jout_bout >= 7'd1 && jout_bout <= jctl_job_bmax)
  else $error("ust_jout: B_out %0d outside 1 to B_max %0d", jout_bout, jctl_job_bmax);

  assert property (@(posedge clk) disable iff (!rst_n) jout_done |-> vexp_past_bout)
  else $error("ust_jout: an exponent past B_out - 1 is not zero");

  assert property (@(posedge clk) disable iff (!rst_n)
    jout_done |-> jout_rank_deficient == deficient)
  else $error("ust_jout: RANK_DEFICIENT disagrees with the emitted eigenvalues");

  // the results hold from done until the next run
  assert property (@(posedge clk) disable iff (!rst_n)
    jout_done ##1 !jctl_run_start |-> $stable(jout_bout) && $stable(jout_eig) &&
        $stable(jout_order) && $stable(jout_vexp))
  else $error("ust_jout: results changed right after done");

endmodule
