module ust_jdma_wlen (
    clk,
    rst_n,
    aw_valid,
    aw_ready,
    aw_len,
    w_fire,
    w_open,
    w_last
);

  localparam LEN_W = 8;
  localparam BURST_LEN_W = 4;
  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam CNT_W = 4;

  input clk;
  input rst_n;
  input aw_valid;
  input aw_ready;
  // bursts are at most 16 beats long
  /* verilator lint_off UNUSEDSIGNAL */
  input [LEN_W-1:0] aw_len;
  /* verilator lint_on UNUSEDSIGNAL */
  input w_fire;
  output w_open;
  output w_last;

  // A length is taken when its address is first shown, not at its handshake, so that W never
  // waits for AWREADY. At most eight bursts are open, so eight entries suffice.
  reg [BURST_LEN_W-1:0] len_entry[0:DEPTH-1];
  reg [PTR_W-1:0] len_wr;
  reg [PTR_W-1:0] len_rd;
  reg [CNT_W-1:0] len_count;
  reg aw_shown;
  reg [BURST_LEN_W-1:0] w_beat;

  wire aw_new = aw_valid && !aw_shown;
  wire len_pop = w_fire && w_last;

  assign w_open = (len_count != {CNT_W{1'b0}});
  assign w_last = (w_beat == len_entry[len_rd]);

  always @(posedge clk) begin
    if (aw_new) len_entry[len_wr] <= aw_len[BURST_LEN_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wr <= {PTR_W{1'b0}};
      len_rd <= {PTR_W{1'b0}};
      len_count <= {CNT_W{1'b0}};
      aw_shown <= 1'b0;
      w_beat <= {BURST_LEN_W{1'b0}};
    end else begin
      aw_shown <= aw_valid && !aw_ready;
      if (aw_new) len_wr <= len_wr + 1'b1;
      if (len_pop) len_rd <= len_rd + 1'b1;
      if (aw_new && !len_pop) len_count <= len_count + 1'b1;
      else if (!aw_new && len_pop) len_count <= len_count - 1'b1;
      if (len_pop) w_beat <= {BURST_LEN_W{1'b0}};
      else if (w_fire) w_beat <= w_beat + 1'b1;
    end
  end

endmodule
