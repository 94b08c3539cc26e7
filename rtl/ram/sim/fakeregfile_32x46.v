module fakeregfile_32x46 (
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in,
    rclk,
    ren_in,
    raddr_in,
    rdata_out
);

  input wclk;
  input wen_in;
  input [4:0] waddr_in;
  input [45:0] wdata_in;
  input [45:0] wmask_in;
  input rclk;
  input ren_in;
  input [4:0] raddr_in;
  output reg [45:0] rdata_out;

  reg [45:0] model_mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      model_mem[waddr_in] <= (model_mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // on one clock a read of the address being written returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= model_mem[raddr_in];
    end
  end

endmodule
