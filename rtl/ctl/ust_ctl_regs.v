module ust_ctl_regs (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    reg_enable,
    reg_q_push,
    reg_q_addr,
    reg_comp_pop,
    seq_busy,
    seq_comp_push,
    q_level,
    q_full,
    q_empty,
    comp_head,
    comp_empty
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // block constants, the precoder's by default
  parameter Q_LEVEL_W = 6;
  parameter STW_W = 22;
  parameter [31:0] ID_VALUE = UST_ID_VALUE;

  // The build words depend on the block's build header, which only the instance reads, so every
  // instance must set them.
  parameter [31:0] BUILD_VALUE = 32'd0;
  parameter [31:0] BUILD2_VALUE = 32'd0;

  localparam AXIL_ADDR_W = 12;
  localparam AXIL_DATA_W = 32;
  localparam AXIL_STRB_W = 4;
  localparam Q_ADDR_W = 26;
  localparam TAG_W = 16;
  localparam COMP_W = TAG_W + STW_W;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  input clk;
  input rst_n;
  // the byte offset within a register is left to the strobes
  /* verilator lint_off UNUSEDSIGNAL */
  input [AXIL_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  // protection bits are accepted and not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_axil_awvalid;
  output s_axil_awready;
  input [AXIL_DATA_W-1:0] s_axil_wdata;
  input [AXIL_STRB_W-1:0] s_axil_wstrb;
  input s_axil_wvalid;
  output s_axil_wready;
  output [1:0] s_axil_bresp;
  output s_axil_bvalid;
  input s_axil_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input [AXIL_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_axil_arvalid;
  output s_axil_arready;
  output [AXIL_DATA_W-1:0] s_axil_rdata;
  output [1:0] s_axil_rresp;
  output s_axil_rvalid;
  input s_axil_rready;
  output irq;
  output reg_enable;
  output reg_q_push;
  output [Q_ADDR_W-1:0] reg_q_addr;
  output reg_comp_pop;
  input seq_busy;
  input seq_comp_push;
  input [Q_LEVEL_W-1:0] q_level;
  input q_full;
  input q_empty;
  input [COMP_W-1:0] comp_head;
  input comp_empty;

  reg regs_live;

  reg aw_full;
  reg [AXIL_ADDR_W-1:2] aw_addr_q;
  reg w_full;
  reg [AXIL_DATA_W-1:0] w_data_q;
  reg [AXIL_STRB_W-1:0] w_strb_q;
  reg bvalid_q;
  reg [1:0] bresp_q;

  reg ar_full;
  reg [AXIL_ADDR_W-1:2] ar_addr_q;
  reg rvalid_q;
  reg [1:0] rresp_q;
  reg [AXIL_DATA_W-1:0] rdata_q;

  reg ctrl_enable;
  reg irq_en;
  reg irq_status;
  reg irq_q;
  reg [1:0] error_bits;

  // ports stay closed until the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) regs_live <= 1'b0;
    else regs_live <= 1'b1;
  end

  // write channel, one transaction at a time
  assign s_axil_awready = regs_live & ~aw_full & ~bvalid_q;
  assign s_axil_wready  = regs_live & ~w_full & ~bvalid_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  wire aw_fire = s_axil_awvalid & s_axil_awready;
  wire w_fire = s_axil_wvalid & s_axil_wready;
  wire wr_exec = aw_full & w_full;

  always @(posedge clk) begin
    if (aw_fire) aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // write decode on the word address, the strobes pick the bytes
  wire [AXIL_ADDR_W-1:0] wr_word = {aw_addr_q, 2'b00};
  wire wr_id = (wr_word == UST_REG_ID);
  wire wr_build = (wr_word == UST_REG_BUILD);
  wire wr_build2 = (wr_word == UST_REG_BUILD2);
  wire wr_ctrl = (wr_word == UST_REG_CTRL);
  wire wr_status = (wr_word == UST_REG_STATUS);
  wire wr_push = (wr_word == UST_REG_PUSH);
  wire wr_qlevel = (wr_word == UST_REG_QLEVEL);
  wire wr_comp_status = (wr_word == UST_REG_COMP_STATUS);
  wire wr_comp_pop = (wr_word == UST_REG_COMP_POP);
  wire wr_irq_en = (wr_word == UST_REG_IRQ_EN);
  wire wr_irq_status = (wr_word == UST_REG_IRQ_STATUS);
  wire wr_error = (wr_word == UST_REG_ERROR);
  wire wr_known = wr_id | wr_build | wr_build2 | wr_ctrl | wr_status | wr_push | wr_qlevel |
      wr_comp_status | wr_comp_pop | wr_irq_en | wr_irq_status | wr_error;

  wire [AXIL_DATA_W-1:0] w_byte_mask = {
    {8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}
  };
  wire [AXIL_DATA_W-1:0] w_masked = w_data_q & w_byte_mask;

  // a push with no strobe writes nothing and is not a push
  wire push_req = wr_exec & wr_push & (|w_strb_q);
  wire push_full = push_req & q_full;
  wire push_misaligned = push_req & (|w_masked[5:0]);
  wire push_refused = push_full | push_misaligned;
  assign reg_q_push = push_req & ~push_refused;
  assign reg_q_addr = w_masked[31:6];

  wire ctrl_write = wr_exec & wr_ctrl & w_strb_q[0];
  wire irq_en_write = wr_exec & wr_irq_en & w_strb_q[0];
  wire irq_clear = wr_exec & wr_irq_status & w_strb_q[0] & w_data_q[0];
  wire [1:0] error_clear = {2{wr_exec & wr_error & w_strb_q[0]}} & w_data_q[1:0];
  wire [1:0] error_set = {push_misaligned, push_full};

  // a set in the same cycle as a one-to-clear wins
  wire irq_status_next = (irq_status & ~irq_clear) | seq_comp_push;
  wire [1:0] error_next = (error_bits & ~error_clear) | error_set;

  // irq leaves a flop, loaded from the next values of both bits, so that a write of IRQ_EN in
  // the cycle of a completion can never pass a pulse through the skew of two registers
  wire irq_en_next = irq_en_write ? w_data_q[0] : irq_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
      ctrl_enable <= 1'b0;
      irq_en <= 1'b0;
      irq_status <= 1'b0;
      irq_q <= 1'b0;
      error_bits <= 2'b00;
    end else begin
      if (aw_fire) aw_full <= 1'b1;
      else if (wr_exec) aw_full <= 1'b0;

      if (w_fire) w_full <= 1'b1;
      else if (wr_exec) w_full <= 1'b0;

      if (wr_exec) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (~wr_known | push_refused) ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end

      if (ctrl_write) ctrl_enable <= w_data_q[0];
      irq_en <= irq_en_next;
      irq_status <= irq_status_next;
      irq_q <= irq_status_next & irq_en_next;
      error_bits <= error_next;
    end
  end

  assign reg_enable = ctrl_enable;
  assign irq = irq_q;

  // read channel, one transaction at a time
  assign s_axil_arready = regs_live & ~ar_full & ~rvalid_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  wire ar_fire = s_axil_arvalid & s_axil_arready;
  wire rd_exec = ar_full;

  always @(posedge clk) begin
    if (ar_fire) ar_addr_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
  end

  wire [AXIL_ADDR_W-1:0] rd_word = {ar_addr_q, 2'b00};
  wire [TAG_W-1:0] comp_tag = comp_head[COMP_W-1:STW_W];
  wire [STW_W-1:0] comp_status = comp_head[STW_W-1:0];

  // read mux, with write-then-read order on the two one-to-clear registers
  reg [AXIL_DATA_W-1:0] rd_value;
  reg rd_known;
  always @(*) begin
    rd_value = {AXIL_DATA_W{1'b0}};
    rd_known = 1'b1;
    case (rd_word)
      UST_REG_ID: rd_value = ID_VALUE;
      UST_REG_BUILD: rd_value = BUILD_VALUE;
      UST_REG_BUILD2: rd_value = BUILD2_VALUE;
      UST_REG_CTRL: rd_value[0] = ctrl_enable;
      UST_REG_STATUS: rd_value[3:0] = {~comp_empty, q_empty, q_full, seq_busy};
      UST_REG_PUSH: rd_value = {AXIL_DATA_W{1'b0}};
      UST_REG_QLEVEL: rd_value[Q_LEVEL_W-1:0] = q_level;
      UST_REG_COMP_STATUS: rd_value[STW_W-1:0] = comp_empty ? {STW_W{1'b0}} : comp_status;
      UST_REG_COMP_POP: rd_value = comp_empty ? {AXIL_DATA_W{1'b0}} : {1'b1, 15'd0, comp_tag};
      UST_REG_IRQ_EN: rd_value[0] = irq_en;
      UST_REG_IRQ_STATUS: rd_value[0] = irq_status & ~irq_clear;
      UST_REG_ERROR: rd_value[1:0] = error_next;
      default: rd_known = 1'b0;
    endcase
  end

  assign reg_comp_pop = rd_exec & (rd_word == UST_REG_COMP_POP) & ~comp_empty;

  always @(posedge clk) begin
    if (rd_exec) rdata_q <= rd_value;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full  <= 1'b0;
      rvalid_q <= 1'b0;
      rresp_q  <= RESP_OKAY;
    end else begin
      if (ar_fire) ar_full <= 1'b1;
      else if (rd_exec) ar_full <= 1'b0;

      if (rd_exec) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rd_known ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

endmodule
