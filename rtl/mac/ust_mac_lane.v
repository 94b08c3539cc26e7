module ust_mac_lane (
    clk,
    rst_n,
    mac_a,
    mac_b,
    mac_conj,
    mac_first,
    mac_cap,
    mac_cap_bank,
    mac_cap_slot,
    mac_rd_bank,
    mac_rd_slot,
    mac_sum,
    mac_slot_q
);

  // the shared definitions are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = 8;

  input clk;
  input rst_n;
  input [UST_CWIDE_W-1:0] mac_a;
  input [UST_CWIDE_W-1:0] mac_b;
  input mac_conj;
  input mac_first;
  input mac_cap;
  input mac_cap_bank;
  input [1:0] mac_cap_slot;
  input mac_rd_bank;
  input [1:0] mac_rd_slot;
  output [UST_CWIDE_W-1:0] mac_sum;
  output reg [UST_CWIDE_W-1:0] mac_slot_q;

  // operand registers
  reg [UST_CWIDE_W-1:0] mac_a_s4;
  reg [UST_CWIDE_W-1:0] mac_b_s4;
  reg mac_conj_s4;

  always @(posedge clk) begin
    mac_a_s4 <= mac_a;
    mac_b_s4 <= mac_b;
    mac_conj_s4 <= mac_conj;
  end

  // product
  wire [UST_CWIDE_W-1:0] mac_prod;

  ust_cmul u_cmul (
      .clk(clk),
      .a(mac_a_s4),
      .b(mac_b_s4),
      .conj_b(mac_conj_s4),
      .y(mac_prod)
  );

  // Four dot products rotate through the adder, so its output is the running sum of the
  // product arriving now. The first term of a dot product adds to +0 instead.
  // the first flag arrives a cycle early and is registered here to keep its fanout local
  reg mac_first_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_first_s11 <= 1'b0;
    else mac_first_s11 <= mac_first;
  end

  wire [UST_CWIDE_W-1:0] mac_acc = mac_first_s11 ? {UST_CWIDE_W{1'b0}} : mac_sum;

  ust_cadd u_cadd (
      .clk(clk),
      .a  (mac_acc),
      .b  (mac_prod),
      .y  (mac_sum)
  );

  // result slots, two banks of four
  reg [UST_CWIDE_W-1:0] mac_slot[0:SLOTS-1];

  always @(posedge clk) begin
    if (mac_cap) mac_slot[{mac_cap_bank, mac_cap_slot}] <= mac_sum;
    mac_slot_q <= mac_slot[{mac_rd_bank, mac_rd_slot}];
  end

endmodule
