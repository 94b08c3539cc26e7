module ust_chol_board (
    clk,
    rst_n,
    board_rmw,
    board_rmw_row,
    board_land,
    board_land_row,
    board_hold_a,
    board_hold_a_row,
    board_hold_b,
    board_hold_b_row,
    board_free_a,
    board_free_a_row,
    board_free_b,
    board_free_b_row,
    board_busy,
    board_hard,
    board_wait
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = UST_LAYER_W + 1;
  localparam WAIT_W = 3;
  localparam FLY_W = 2;
  localparam OP_TO_READ = UST_CMUL_LAT - 1;
  localparam OP_TO_WRITE = UST_CMUL_LAT + UST_FMS_LAT;
  localparam [WAIT_W-1:0] RMW_GAP = OP_TO_WRITE - OP_TO_READ;

  input clk;
  input rst_n;
  input board_rmw;
  input [IDX_W-1:0] board_rmw_row;
  input board_land;
  input [IDX_W-1:0] board_land_row;
  input board_hold_a;
  input [IDX_W-1:0] board_hold_a_row;
  input board_hold_b;
  input [IDX_W-1:0] board_hold_b_row;
  input board_free_a;
  input [IDX_W-1:0] board_free_a_row;
  input board_free_b;
  input [IDX_W-1:0] board_free_b_row;
  output [UST_L_MAX-1:0] board_busy;
  output [UST_L_MAX-1:0] board_hard;
  output [UST_L_MAX-1:0] board_wait;

  genvar row;

  // A row update lands a fixed time after its issue, so a later update of
  // the same row may issue once its read falls after that write (wait at
  // zero). Pivot, load and X row writes land when the port is free, so they
  // hold the row (hard) until they do. Busy marks any write on its way.
  generate
    for (row = 0; row < UST_L_MAX; row = row + 1) begin : g_row
      localparam [IDX_W-1:0] ROW = row;
      wire board_row_rmw = board_rmw && (board_rmw_row == ROW);
      wire board_row_land = board_land && (board_land_row == ROW);
      wire board_row_hold = (board_hold_a && board_hold_a_row == ROW) ||
          (board_hold_b && board_hold_b_row == ROW);
      wire board_row_free = (board_free_a && board_free_a_row == ROW) ||
          (board_free_b && board_free_b_row == ROW);
      reg board_row_hard;
      reg [WAIT_W-1:0] board_row_count;
      reg [FLY_W-1:0] board_row_fly;
      // the late issue only picks between two counts made ahead
      wire [FLY_W-1:0] board_row_fly_kept = board_row_fly -
          {{(FLY_W - 1) {1'b0}}, board_row_land};
      wire [FLY_W-1:0] board_row_fly_more = board_row_fly_kept + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          board_row_hard  <= 1'b0;
          board_row_count <= {WAIT_W{1'b0}};
          board_row_fly   <= {FLY_W{1'b0}};
        end else begin
          board_row_hard <= board_row_hold || (board_row_hard && !board_row_free);
          board_row_fly <= board_row_rmw ? board_row_fly_more : board_row_fly_kept;
          if (board_row_rmw) begin
            board_row_count <= RMW_GAP;
          end else if (board_row_count != {WAIT_W{1'b0}}) begin
            board_row_count <= board_row_count - 1'b1;
          end
        end
      end

      assign board_hard[row] = board_row_hard;
      assign board_wait[row] = (board_row_count != {WAIT_W{1'b0}});
      assign board_busy[row] = board_row_hard || (board_row_fly != {FLY_W{1'b0}});
    end
  endgenerate

endmodule
