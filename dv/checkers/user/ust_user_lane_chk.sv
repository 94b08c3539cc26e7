module ust_user_lane_chk #(
    parameter int TAG_W   = 6,
    parameter int ADD_LAT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lane_read,
    input logic [TAG_W-1:0] lane_read_tag,
    input logic sum_vld_s1,
    input logic [TAG_W-1:0] sum_tag_s1,
    input logic [ADD_LAT-1:0] sum_pipe,
    input logic [TAG_W*ADD_LAT-1:0] sum_tag_pipe
);

  logic sum_clash;

  always_comb begin
    sum_clash = sum_vld_s1 && sum_tag_s1 == lane_read_tag;
    for (int stage = 0; stage < ADD_LAT - 1; stage++) begin
      if (sum_pipe[stage] && sum_tag_pipe[TAG_W*stage+:TAG_W] == lane_read_tag) sum_clash = 1'b1;
    end
  end

  // an accumulator is never read back while its previous sum is still in the adder, except in
  // the cycle that sum leaves it
  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) lane_read |-> !sum_clash);

endmodule
