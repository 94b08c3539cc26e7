module ust_chol_slots (
    clk,
    rst_n,
    slot_owner_busy,
    slot_owner,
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

  localparam ENGINES = 3;
  localparam ROW_ADDR_W = $clog2(UST_L_MAX);
  localparam A_W = (UST_L_MAX + 1) * UST_CWIDE_W;
  localparam X_W = UST_L_MAX * UST_CWIDE_W;

  input clk;
  input rst_n;
  input [ENGINES-1:0] slot_owner_busy;
  input [ENGINES*UST_SLOT_W-1:0] slot_owner;
  input [ENGINES-1:0] slot_a_wr_en;
  input [ENGINES*ROW_ADDR_W-1:0] slot_a_wr_addr;
  input [ENGINES*A_W-1:0] slot_a_wr_data;
  input [ENGINES-1:0] slot_a_rd_en;
  input [ENGINES*ROW_ADDR_W-1:0] slot_a_rd_addr;
  output [ENGINES*A_W-1:0] slot_a_rd_data;
  input [ENGINES-1:0] slot_x_wr_en;
  input [ENGINES*ROW_ADDR_W-1:0] slot_x_wr_addr;
  input [ENGINES*X_W-1:0] slot_x_wr_data;
  input [ENGINES-1:0] slot_x_rd_en;
  input [ENGINES*ROW_ADDR_W-1:0] slot_x_rd_addr;
  output [ENGINES*X_W-1:0] slot_x_rd_data;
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
  genvar engine;

  // One [A, Y] array and one X array per slot. A slot is driven by the
  // engine that holds it, and two engines never hold the same slot.
  generate
    for (slot = 0; slot < UST_SLOTS; slot = slot + 1) begin : g_slot
      reg [ENGINES-1:0] slot_here;
      reg slot_a_we;
      reg [ROW_ADDR_W-1:0] slot_a_wa;
      reg [A_W-1:0] slot_a_wd;
      reg slot_a_re;
      reg [ROW_ADDR_W-1:0] slot_a_ra;
      reg slot_x_we;
      reg [ROW_ADDR_W-1:0] slot_x_wa;
      reg [X_W-1:0] slot_x_wd;
      reg slot_x_re;
      reg [ROW_ADDR_W-1:0] slot_x_ra;
      integer owner;

      always @(*) begin
        slot_a_we = 1'b0;
        slot_a_wa = {ROW_ADDR_W{1'b0}};
        slot_a_wd = {A_W{1'b0}};
        slot_a_re = 1'b0;
        slot_a_ra = {ROW_ADDR_W{1'b0}};
        slot_x_we = 1'b0;
        slot_x_wa = {ROW_ADDR_W{1'b0}};
        slot_x_wd = {X_W{1'b0}};
        slot_x_re = 1'b0;
        slot_x_ra = {ROW_ADDR_W{1'b0}};
        for (owner = 0; owner < ENGINES; owner = owner + 1) begin
          slot_here[owner] = slot_owner_busy[owner] &&
              (slot_owner[owner*UST_SLOT_W+:UST_SLOT_W] == slot);
          if (slot_here[owner]) begin
            slot_a_we = slot_a_wr_en[owner];
            slot_a_wa = slot_a_wr_addr[owner*ROW_ADDR_W+:ROW_ADDR_W];
            slot_a_wd = slot_a_wr_data[owner*A_W+:A_W];
            slot_a_re = slot_a_rd_en[owner];
            slot_a_ra = slot_a_rd_addr[owner*ROW_ADDR_W+:ROW_ADDR_W];
            slot_x_we = slot_x_wr_en[owner];
            slot_x_wa = slot_x_wr_addr[owner*ROW_ADDR_W+:ROW_ADDR_W];
            slot_x_wd = slot_x_wr_data[owner*X_W+:X_W];
            slot_x_re = slot_x_rd_en[owner];
            slot_x_ra = slot_x_rd_addr[owner*ROW_ADDR_W+:ROW_ADDR_W];
          end
        end
      end

      wire slot_x_mac = mac_x_req && (pwr_x_slot == slot) && !slot_x_re;

      ust_ram_1r1w #(
          .DEPTH(UST_L_MAX),
          .WIDTH(A_W)
      ) u_ram_a (
          .clk    (clk),
          .wr_en  (slot_a_we),
          .wr_addr(slot_a_wa),
          .wr_data(slot_a_wd),
          .rd_en  (slot_a_re),
          .rd_addr(slot_a_ra),
          .rd_data(slot_a_data[slot])
      );

      ust_ram_1r1w #(
          .DEPTH(UST_L_MAX),
          .WIDTH(X_W)
      ) u_ram_x (
          .clk    (clk),
          .wr_en  (slot_x_we),
          .wr_addr(slot_x_wa),
          .wr_data(slot_x_wd),
          .rd_en  (slot_x_re || slot_x_mac),
          .rd_addr(slot_x_re ? slot_x_ra : mac_x_row[ROW_ADDR_W-1:0]),
          .rd_data(slot_x_data[slot])
      );
    end
  endgenerate

  // each engine reads its own slot
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_read
      wire [UST_SLOT_W-1:0] slot_of = slot_owner[engine*UST_SLOT_W+:UST_SLOT_W];
      assign slot_a_rd_data[engine*A_W+:A_W] = slot_a_data[slot_of];
      assign slot_x_rd_data[engine*X_W+:X_W] = slot_x_data[slot_of];
    end
  endgenerate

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
