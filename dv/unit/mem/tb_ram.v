module tb_ram (
    clk,
    p128x48_en,
    p128x48_we,
    p128x48_addr,
    p128x48_wdata,
    p128x48_rdata,
    p512x40_en,
    p512x40_we,
    p512x40_addr,
    p512x40_wdata,
    p512x40_rdata,
    p256x32_en,
    p256x32_we,
    p256x32_addr,
    p256x32_wdata,
    p256x32_rdata,
    p64x48_en,
    p64x48_we,
    p64x48_addr,
    p64x48_wdata,
    p64x48_rdata,
    r128x64_wr_en,
    r128x64_wr_addr,
    r128x64_wr_data,
    r128x64_rd_en,
    r128x64_rd_addr,
    r128x64_rd_data,
    r64x100_wr_en,
    r64x100_wr_addr,
    r64x100_wr_data,
    r64x100_rd_en,
    r64x100_rd_addr,
    r64x100_rd_data,
    r96x46_wr_en,
    r96x46_wr_addr,
    r96x46_wr_data,
    r96x46_rd_en,
    r96x46_rd_addr,
    r96x46_rd_data,
    r16x64_wr_en,
    r16x64_wr_addr,
    r16x64_wr_data,
    r16x64_rd_en,
    r16x64_rd_addr,
    r16x64_rd_data,
    d32x48_wr_en,
    d32x48_wr_addr,
    d32x48_wr_data,
    d32x48_rd0_en,
    d32x48_rd0_addr,
    d32x48_rd0_data,
    d32x48_rd1_en,
    d32x48_rd1_addr,
    d32x48_rd1_data,
    a24x40_wr_en,
    a24x40_wr_addr,
    a24x40_wr_data,
    a24x40_rd_en,
    a24x40_rd_addr,
    a24x40_rd_data,
    e32x48_wr_en,
    e32x48_wr_addr,
    e32x48_wr_data,
    e32x48_rd0_en,
    e32x48_rd0_addr,
    e32x48_rd0_data,
    e32x48_rd1_en,
    e32x48_rd1_addr,
    e32x48_rd1_data,
    rst_in_n,
    rst_out_n
);

  input clk;
  input p128x48_en;
  input p128x48_we;
  input [6:0] p128x48_addr;
  input [47:0] p128x48_wdata;
  output [47:0] p128x48_rdata;
  input p512x40_en;
  input p512x40_we;
  input [8:0] p512x40_addr;
  input [39:0] p512x40_wdata;
  output [39:0] p512x40_rdata;
  input p256x32_en;
  input p256x32_we;
  input [7:0] p256x32_addr;
  input [31:0] p256x32_wdata;
  output [31:0] p256x32_rdata;
  input p64x48_en;
  input p64x48_we;
  input [5:0] p64x48_addr;
  input [47:0] p64x48_wdata;
  output [47:0] p64x48_rdata;
  input r128x64_wr_en;
  input [6:0] r128x64_wr_addr;
  input [63:0] r128x64_wr_data;
  input r128x64_rd_en;
  input [6:0] r128x64_rd_addr;
  output [63:0] r128x64_rd_data;
  input r64x100_wr_en;
  input [5:0] r64x100_wr_addr;
  input [99:0] r64x100_wr_data;
  input r64x100_rd_en;
  input [5:0] r64x100_rd_addr;
  output [99:0] r64x100_rd_data;
  input r96x46_wr_en;
  input [6:0] r96x46_wr_addr;
  input [45:0] r96x46_wr_data;
  input r96x46_rd_en;
  input [6:0] r96x46_rd_addr;
  output [45:0] r96x46_rd_data;
  input r16x64_wr_en;
  input [3:0] r16x64_wr_addr;
  input [63:0] r16x64_wr_data;
  input r16x64_rd_en;
  input [3:0] r16x64_rd_addr;
  output [63:0] r16x64_rd_data;
  input d32x48_wr_en;
  input [4:0] d32x48_wr_addr;
  input [47:0] d32x48_wr_data;
  input d32x48_rd0_en;
  input [4:0] d32x48_rd0_addr;
  output [47:0] d32x48_rd0_data;
  input d32x48_rd1_en;
  input [4:0] d32x48_rd1_addr;
  output [47:0] d32x48_rd1_data;
  input a24x40_wr_en;
  input [4:0] a24x40_wr_addr;
  input [39:0] a24x40_wr_data;
  input a24x40_rd_en;
  input [4:0] a24x40_rd_addr;
  output [39:0] a24x40_rd_data;
  input e32x48_wr_en;
  input [4:0] e32x48_wr_addr;
  input [47:0] e32x48_wr_data;
  input e32x48_rd0_en;
  input [4:0] e32x48_rd0_addr;
  output [47:0] e32x48_rd0_data;
  input e32x48_rd1_en;
  input [4:0] e32x48_rd1_addr;
  output [47:0] e32x48_rd1_data;
  input rst_in_n;
  output rst_out_n;

  ust_ram_1p #(
      .DEPTH(128),
      .WIDTH(48)
  ) u_p128x48 (
      .clk(clk),
      .en(p128x48_en),
      .we(p128x48_we),
      .addr(p128x48_addr),
      .wdata(p128x48_wdata),
      .rdata(p128x48_rdata)
  );

  ust_ram_1p #(
      .DEPTH(512),
      .WIDTH(40)
  ) u_p512x40 (
      .clk(clk),
      .en(p512x40_en),
      .we(p512x40_we),
      .addr(p512x40_addr),
      .wdata(p512x40_wdata),
      .rdata(p512x40_rdata)
  );

  ust_ram_1p #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_p256x32 (
      .clk(clk),
      .en(p256x32_en),
      .we(p256x32_we),
      .addr(p256x32_addr),
      .wdata(p256x32_wdata),
      .rdata(p256x32_rdata)
  );

  ust_ram_1p #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_p64x48 (
      .clk(clk),
      .en(p64x48_en),
      .we(p64x48_we),
      .addr(p64x48_addr),
      .wdata(p64x48_wdata),
      .rdata(p64x48_rdata)
  );

  ust_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_r128x64 (
      .clk(clk),
      .wr_en(r128x64_wr_en),
      .wr_addr(r128x64_wr_addr),
      .wr_data(r128x64_wr_data),
      .rd_en(r128x64_rd_en),
      .rd_addr(r128x64_rd_addr),
      .rd_data(r128x64_rd_data)
  );

  ust_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_r64x100 (
      .clk(clk),
      .wr_en(r64x100_wr_en),
      .wr_addr(r64x100_wr_addr),
      .wr_data(r64x100_wr_data),
      .rd_en(r64x100_rd_en),
      .rd_addr(r64x100_rd_addr),
      .rd_data(r64x100_rd_data)
  );

  ust_ram_1r1w #(
      .DEPTH(96),
      .WIDTH(46)
  ) u_r96x46 (
      .clk(clk),
      .wr_en(r96x46_wr_en),
      .wr_addr(r96x46_wr_addr),
      .wr_data(r96x46_wr_data),
      .rd_en(r96x46_rd_en),
      .rd_addr(r96x46_rd_addr),
      .rd_data(r96x46_rd_data)
  );

  ust_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_r16x64 (
      .clk(clk),
      .wr_en(r16x64_wr_en),
      .wr_addr(r16x64_wr_addr),
      .wr_data(r16x64_wr_data),
      .rd_en(r16x64_rd_en),
      .rd_addr(r16x64_rd_addr),
      .rd_data(r16x64_rd_data)
  );

  ust_ram_2r1w #(
      .DEPTH(32),
      .WIDTH(48)
  ) u_d32x48 (
      .clk(clk),
      .wr_en(d32x48_wr_en),
      .wr_addr(d32x48_wr_addr),
      .wr_data(d32x48_wr_data),
      .rd0_en(d32x48_rd0_en),
      .rd0_addr(d32x48_rd0_addr),
      .rd0_data(d32x48_rd0_data),
      .rd1_en(d32x48_rd1_en),
      .rd1_addr(d32x48_rd1_addr),
      .rd1_data(d32x48_rd1_data)
  );

  ust_ram_1r1w #(
      .DEPTH(24),
      .WIDTH(40),
      .ADDR_REG(1)
  ) u_a24x40 (
      .clk(clk),
      .wr_en(a24x40_wr_en),
      .wr_addr(a24x40_wr_addr),
      .wr_data(a24x40_wr_data),
      .rd_en(a24x40_rd_en),
      .rd_addr(a24x40_rd_addr),
      .rd_data(a24x40_rd_data)
  );

  ust_ram_2r1w #(
      .DEPTH(32),
      .WIDTH(48),
      .ADDR_REG(1)
  ) u_e32x48 (
      .clk(clk),
      .wr_en(e32x48_wr_en),
      .wr_addr(e32x48_wr_addr),
      .wr_data(e32x48_wr_data),
      .rd0_en(e32x48_rd0_en),
      .rd0_addr(e32x48_rd0_addr),
      .rd0_data(e32x48_rd0_data),
      .rd1_en(e32x48_rd1_en),
      .rd1_addr(e32x48_rd1_addr),
      .rd1_data(e32x48_rd1_data)
  );

  ust_sync_rst u_sync_rst (
      .clk(clk),
      .rst_in_n(rst_in_n),
      .rst_out_n(rst_out_n)
  );

endmodule
