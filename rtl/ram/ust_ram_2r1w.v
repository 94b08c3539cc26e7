module ust_ram_2r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 48
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd0_en,
    rd0_addr,
    rd0_data,
    rd1_en,
    rd1_addr,
    rd1_data
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd0_en;
  input [ADDR_W-1:0] rd0_addr;
  output [WIDTH-1:0] rd0_data;
  input rd1_en;
  input [ADDR_W-1:0] rd1_addr;
  output [WIDTH-1:0] rd1_data;

  // no macro has two read ports, so this one is always flops
  reg [WIDTH-1:0] flop_mem[0:DEPTH-1];
  reg [WIDTH-1:0] flop_rd0_data;
  reg [WIDTH-1:0] flop_rd1_data;

  // a short array reads zero past its end
  generate
    wire rd0_addr_ok;
    if (DEPTH == (1 << ADDR_W)) begin : g_rd0_addr_ok_full
      assign rd0_addr_ok = 1'b1;
    end else begin : g_rd0_addr_ok_short
      localparam integer LAST_INDEX = DEPTH - 1;
      localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
      assign rd0_addr_ok = (rd0_addr <= LAST);
    end
    wire rd1_addr_ok;
    if (DEPTH == (1 << ADDR_W)) begin : g_rd1_addr_ok_full
      assign rd1_addr_ok = 1'b1;
    end else begin : g_rd1_addr_ok_short
      localparam integer LAST_INDEX = DEPTH - 1;
      localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
      assign rd1_addr_ok = (rd1_addr <= LAST);
    end
  endgenerate

  always @(posedge clk) begin
    if (wr_en) begin
      flop_mem[wr_addr] <= wr_data;
    end
    if (rd0_en) begin
      flop_rd0_data <= rd0_addr_ok ? flop_mem[rd0_addr] : {WIDTH{1'b0}};
    end
    if (rd1_en) begin
      flop_rd1_data <= rd1_addr_ok ? flop_mem[rd1_addr] : {WIDTH{1'b0}};
    end
  end

  assign rd0_data = flop_rd0_data;
  assign rd1_data = flop_rd1_data;

endmodule
