module ust_sync_rst (
    clk,
    rst_in_n,
    rst_out_n
);

  input clk;
  input rst_in_n;
  output rst_out_n;

  reg sync_meta;
  reg sync_out;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_meta <= 1'b0;
      sync_out  <= 1'b0;
    end else begin
      sync_meta <= 1'b1;
      sync_out  <= sync_meta;
    end
  end

  assign rst_out_n = sync_out;

endmodule
