module ust_chol_slots (
    clk,
    rst_n,
    slot_active,
    slot_a_wr_en,
    slot_a_wr_addr,
    slot_a_wr_data,
    slot_a_rd_en,
    slot_a_rd_addr,
    slot_a_rd_data,
    slot_x_wr_en,
    slot_x_wr_addr,
    slot_x_wr_data,
    slot_x_rd_en,
    slot_x_rd_addr,
    slot_x_rd_data,
    pwr_x_slot,
    mac_x_req,
    mac_x_row,
    mac_x_col,
    chol_x_data
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_ADDR_W = $clog2(UST_L_MAX);
  localparam A_W = (UST_L_MAX + 1) * UST_CWIDE_W;
  localparam X_W = UST_L_MAX * UST_CWIDE_W;

  input clk;
  input rst_n;
  input [UST_SLOT_W-1:0] slot_active;
  input slot_a_wr_en;
  input [ROW_ADDR_W-1:0] slot_a_wr_addr;
  input [A_W-1:0] slot_a_wr_data;
  input slot_a_rd_en;
  input [ROW_ADDR_W-1:0] slot_a_rd_addr;
  output [A_W-1:0] slot_a_rd_data;
  input slot_x_wr_en;
  input [ROW_ADDR_W-1:0] slot_x_wr_addr;
  input [X_W-1:0] slot_x_wr_data;
  input slot_x_rd_en;
  input [ROW_ADDR_W-1:0] slot_x_rd_addr;
  output [X_W-1:0] slot_x_rd_data;
  input [UST_SLOT_W-1:0] pwr_x_slot;
  input mac_x_req;
  // the small build addresses fewer rows than the field holds
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_LAYER_W-1:0] mac_x_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_LAYER_W-1:0] mac_x_col;
  output [UST_CWIDE_W-1:0] chol_x_data;

  wire [A_W-1:0] slot_a_data[0:UST_SLOTS-1];
  wire [X_W-1:0] slot_x_data[0:UST_SLOTS-1];

  genvar slot;

  // one [A, Y] array and one X array per slot
  generate
    for (slot = 0; slot < UST_SLOTS; slot = slot + 1) begin : g_slot
      wire slot_here = (slot_active == slot);
      wire slot_x_own = slot_here && slot_x_rd_en;
      wire slot_x_mac = mac_x_req && (pwr_x_slot == slot) && !slot_x_own;

      ust_ram_1r1w #(
          .DEPTH(UST_L_MAX),
          .WIDTH(A_W)
      ) u_ram_a (
          .clk    (clk),
          .wr_en  (slot_here && slot_a_wr_en),
          .wr_addr(slot_a_wr_addr),
          .wr_data(slot_a_wr_data),
          .rd_en  (slot_here && slot_a_rd_en),
          .rd_addr(slot_a_rd_addr),
          .rd_data(slot_a_data[slot])
      );

      ust_ram_1r1w #(
          .DEPTH(UST_L_MAX),
          .WIDTH(X_W)
      ) u_ram_x (
          .clk    (clk),
          .wr_en  (slot_here && slot_x_wr_en),
          .wr_addr(slot_x_wr_addr),
          .wr_data(slot_x_wr_data),
          .rd_en  (slot_x_own || slot_x_mac),
          .rd_addr(slot_x_own ? slot_x_rd_addr : mac_x_row[ROW_ADDR_W-1:0]),
          .rd_data(slot_x_data[slot])
      );
    end
  endgenerate

  assign slot_a_rd_data = slot_a_data[slot_active];
  assign slot_x_rd_data = slot_x_data[slot_active];

  // X read port for the array
  reg mac_x_valid_s1;
  reg [UST_SLOT_W-1:0] mac_x_slot_s1;
  reg [UST_LAYER_W-1:0] mac_x_col_s1;
  reg [UST_CWIDE_W-1:0] chol_x_data;
  wire [X_W-1:0] mac_x_row_data = slot_x_data[mac_x_slot_s1];

  reg [UST_CWIDE_W-1:0] mac_x_pick;
  integer col;

  // a column past L_max reads as zero
  always @(*) begin
    mac_x_pick = {UST_CWIDE_W{1'b0}};
    for (col = 0; col < UST_L_MAX; col = col + 1) begin
      if (mac_x_col_s1 == col[UST_LAYER_W-1:0]) begin
        mac_x_pick = mac_x_row_data[col*UST_CWIDE_W+:UST_CWIDE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_x_valid_s1 <= 1'b0;
    end else begin
      mac_x_valid_s1 <= mac_x_req;
    end
  end

  always @(posedge clk) begin
    if (mac_x_req) begin
      mac_x_slot_s1 <= pwr_x_slot;
      mac_x_col_s1  <= mac_x_col;
    end
    if (mac_x_valid_s1) begin
      chol_x_data <= mac_x_pick;
    end
  end

endmodule
