module ust_ctl_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head,
    level,
    full,
    empty
);
  parameter WIDTH = 32;
  parameter DEPTH = 32;
  parameter PTR_W = 5;

  input clk;
  input rst_n;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  output [WIDTH-1:0] head;
  output [PTR_W:0] level;
  output full;
  output empty;

  reg [WIDTH-1:0] entry[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W:0] count;

  wire do_push = push & ~full;
  wire do_pop = pop & ~empty;

  assign head  = entry[rd_ptr];
  assign level = count;
  assign full  = (count == DEPTH[PTR_W:0]);
  assign empty = (count == {(PTR_W + 1) {1'b0}});

  // entries are datapath and stay unreset
  always @(posedge clk) begin
    if (do_push) entry[wr_ptr] <= push_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (do_push) wr_ptr <= wr_ptr + 1'b1;
      if (do_pop) rd_ptr <= rd_ptr + 1'b1;
      if (do_push & ~do_pop) count <= count + 1'b1;
      else if (do_pop & ~do_push) count <= count - 1'b1;
    end
  end

endmodule
