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
    mac_slot_q,
    mac_first_q
);

  // the shared definitions are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = 8;
  localparam SIGN_BIT = UST_WIDE_W - 1;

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
  output [1:0] mac_first_q;

  // operand registers, one copy for each multiplier
  // Each half of a and b feeds two multipliers, which loaded a single register with 28 pins.
  // The copies carry keep because synthesis merges equal registers otherwise.
  (* keep *) reg [UST_WIDE_W-1:0] mac_a_rr_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_b_rr_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_a_ii_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_b_ii_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_a_ri_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_b_ri_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_a_ir_s4;
  (* keep *) reg [UST_WIDE_W-1:0] mac_b_ir_s4;

  // Each multiplier also takes a second copy of both fractions for its cross partial products,
  // so that a register bit feeds one 12 x 12 product rather than two.
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_a_rr_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_b_rr_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_a_ii_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_b_ii_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_a_ri_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_b_ri_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_a_ir_cross_s4;
  (* keep *) reg [UST_WIDE_FRAC_W-1:0] mac_b_ir_cross_s4;

  wire [UST_WIDE_W-1:0] mac_a_real = mac_a[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] mac_a_imag = mac_a[UST_CWIDE_W-1:UST_WIDE_W];
  wire [UST_WIDE_W-1:0] mac_b_real = mac_b[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] mac_b_imag = {
    mac_b[UST_CWIDE_W-1] ^ mac_conj, mac_b[UST_CWIDE_W-2:UST_WIDE_W]
  };

  always @(posedge clk) begin
    mac_a_rr_s4 <= mac_a_real;
    mac_b_rr_s4 <= mac_b_real;
    mac_a_ii_s4 <= mac_a_imag;
    mac_b_ii_s4 <= mac_b_imag;
    mac_a_ri_s4 <= mac_a_real;
    mac_b_ri_s4 <= mac_b_imag;
    mac_a_ir_s4 <= mac_a_imag;
    mac_b_ir_s4 <= mac_b_real;
    mac_a_rr_cross_s4 <= mac_a_real[UST_WIDE_FRAC_W-1:0];
    mac_b_rr_cross_s4 <= mac_b_real[UST_WIDE_FRAC_W-1:0];
    mac_a_ii_cross_s4 <= mac_a_imag[UST_WIDE_FRAC_W-1:0];
    mac_b_ii_cross_s4 <= mac_b_imag[UST_WIDE_FRAC_W-1:0];
    mac_a_ri_cross_s4 <= mac_a_real[UST_WIDE_FRAC_W-1:0];
    mac_b_ri_cross_s4 <= mac_b_imag[UST_WIDE_FRAC_W-1:0];
    mac_a_ir_cross_s4 <= mac_a_imag[UST_WIDE_FRAC_W-1:0];
    mac_b_ir_cross_s4 <= mac_b_real[UST_WIDE_FRAC_W-1:0];
  end

  // product, as in ust_cmul
  wire [ UST_WIDE_W-1:0] mac_rr;
  wire [ UST_WIDE_W-1:0] mac_ii;
  wire [ UST_WIDE_W-1:0] mac_ri;
  wire [ UST_WIDE_W-1:0] mac_ir;
  wire [UST_CWIDE_W-1:0] mac_prod;

  ust_fp_mul_split u_mul_rr (
      .clk(clk),
      .a(mac_a_rr_s4),
      .a_cross(mac_a_rr_cross_s4),
      .b(mac_b_rr_s4),
      .b_cross(mac_b_rr_cross_s4),
      .y(mac_rr)
  );

  ust_fp_mul_split u_mul_ii (
      .clk(clk),
      .a(mac_a_ii_s4),
      .a_cross(mac_a_ii_cross_s4),
      .b(mac_b_ii_s4),
      .b_cross(mac_b_ii_cross_s4),
      .y(mac_ii)
  );

  ust_fp_mul_split u_mul_ri (
      .clk(clk),
      .a(mac_a_ri_s4),
      .a_cross(mac_a_ri_cross_s4),
      .b(mac_b_ri_s4),
      .b_cross(mac_b_ri_cross_s4),
      .y(mac_ri)
  );

  ust_fp_mul_split u_mul_ir (
      .clk(clk),
      .a(mac_a_ir_s4),
      .a_cross(mac_a_ir_cross_s4),
      .b(mac_b_ir_s4),
      .b_cross(mac_b_ir_cross_s4),
      .y(mac_ir)
  );

  ust_fp_add u_add_real (
      .clk(clk),
      .a  (mac_rr),
      .b  ({~mac_ii[SIGN_BIT], mac_ii[SIGN_BIT-1:0]}),
      .y  (mac_prod[UST_WIDE_W-1:0])
  );

  ust_fp_add u_add_imag (
      .clk(clk),
      .a  (mac_ri),
      .b  (mac_ir),
      .y  (mac_prod[UST_CWIDE_W-1:UST_WIDE_W])
  );

  // Four dot products rotate through the adder, so its output is the running sum of the
  // product arriving now. The first term of a dot product adds to +0 instead.
  // the first flag arrives a cycle early and is registered here to keep its fanout local
  reg mac_first_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_first_s11 <= 1'b0;
    else mac_first_s11 <= mac_first;
  end

  assign mac_first_q = {2{mac_first_s11}};

  // the first product's zero is kept once a quarter of the sum, so that no one register drives
  // the whole adder input
  (* keep *) reg [3:0] mac_first_part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_first_part <= 4'd0;
    else mac_first_part <= {4{mac_first}};
  end

  wire [UST_CWIDE_W-1:0] mac_acc = mac_sum & ~{
    {(UST_CWIDE_W / 4) {mac_first_part[3]}},
    {(UST_CWIDE_W / 4) {mac_first_part[2]}},
    {(UST_CWIDE_W / 4) {mac_first_part[1]}},
    {(UST_CWIDE_W / 4) {mac_first_part[0]}}
  };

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
