module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [31:0] wd_in;
  output reg [31:0] rd_out;

  reg [31:0] model_mem[0:255];

  // the output is undefined after a write, so a user cannot come to rely on it
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        model_mem[addr_in] <= wd_in;
        rd_out <= {32{1'bx}};
      end else begin
        rd_out <= model_mem[addr_in];
      end
    end
  end

endmodule
