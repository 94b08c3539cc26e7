module ust_mem_rot #(
    parameter LANES = 32,
    parameter WIDTH = 48,
    parameter BACK  = 0
) (
    amount,
    data_in,
    data_out
);

  localparam AMT_W = $clog2(LANES);

  input [AMT_W-1:0] amount;
  input [LANES*WIDTH-1:0] data_in;
  output [LANES*WIDTH-1:0] data_out;

  // forward: out[j] = in[(j + amount) mod LANES], back: out[j] = in[(j - amount) mod LANES]
  wire [LANES*WIDTH-1:0] rot_stage[0:AMT_W];

  assign rot_stage[0] = data_in;

  genvar level;
  genvar lane;
  generate
    for (level = 0; level < AMT_W; level = level + 1) begin : g_level
      localparam STEP = (BACK != 0) ? LANES - (1 << level) : (1 << level);
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam SRC = (lane + STEP) % LANES;
        assign rot_stage[level+1][lane*WIDTH+:WIDTH] = amount[level] ?
            rot_stage[level][SRC*WIDTH+:WIDTH] : rot_stage[level][lane*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign data_out = rot_stage[AMT_W];

endmodule
