module ust_dma_burst (
    clk,
    rst_n,
    start,
    addr0,
    beats0,
    addr1,
    beats1,
    ax_valid,
    ax_ready,
    ax_addr,
    ax_len,
    retire,
    idle
);

  // only the data width is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam PAGE_W = 12;
  localparam BEATS_W = 11;
  localparam LEN_W = 8;
  localparam BURST_W = 5;
  localparam OUT_W = 4;
  localparam BEAT_BYTES = UST_AXI_DW / 8;
  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam [BURST_W-1:0] BURST_MAX = 16;
  localparam [OUT_W-1:0] OUT_MAX = 8;
  localparam [PAGE_W:0] PAGE_BYTES = 1 << PAGE_W;

  input clk;
  input rst_n;
  input start;
  input [ADDR_W-1:0] addr0;
  input [BEATS_W-1:0] beats0;
  input [ADDR_W-1:0] addr1;
  input [BEATS_W-1:0] beats1;
  output ax_valid;
  input ax_ready;
  output [ADDR_W-1:0] ax_addr;
  output [LEN_W-1:0] ax_len;
  input retire;
  output idle;

  reg dma_ax_valid;
  reg [ADDR_W-1:0] dma_ax_addr;
  reg [LEN_W-1:0] dma_ax_len;
  reg [ADDR_W-1:0] dma_next_addr;
  reg [BEATS_W-1:0] dma_rem;
  reg [ADDR_W-1:0] dma_second_addr;
  reg [BEATS_W-1:0] dma_second_beats;
  reg dma_second_pending;
  reg [OUT_W-1:0] dma_out;

  // next burst length: 16 beats, the rest of the region or the rest of the 4 KB page
  wire [PAGE_W:0] dma_page_left = PAGE_BYTES - {1'b0, dma_next_addr[PAGE_W-1:0]};
  wire [PAGE_W:0] dma_page_beats = dma_page_left >> BEAT_SHIFT;
  wire dma_rem_short = (dma_rem < {{(BEATS_W - BURST_W) {1'b0}}, BURST_MAX});
  wire [BURST_W-1:0] dma_len_rem = dma_rem_short ? dma_rem[BURST_W-1:0] : BURST_MAX;
  wire dma_page_short = (dma_page_beats < {{(PAGE_W + 1 - BURST_W) {1'b0}}, dma_len_rem});
  wire [BURST_W-1:0] dma_len = dma_page_short ? dma_page_beats[BURST_W-1:0] : dma_len_rem;

  wire dma_launch = (dma_rem != {BEATS_W{1'b0}}) && (!dma_ax_valid || ax_ready) && (dma_out < OUT_MAX);
  wire dma_region_end = (dma_rem == {{(BEATS_W - BURST_W) {1'b0}}, dma_len});
  wire [ADDR_W-1:0] dma_len_bytes = {{(ADDR_W - BURST_W) {1'b0}}, dma_len} << BEAT_SHIFT;

  assign ax_valid = dma_ax_valid;
  assign ax_addr = dma_ax_addr;
  assign ax_len = dma_ax_len;
  assign idle = (dma_rem == {BEATS_W{1'b0}}) && !dma_second_pending && !dma_ax_valid &&
      (dma_out == {OUT_W{1'b0}});

  // burst payload
  always @(posedge clk) begin
    if (dma_launch) begin
      dma_ax_addr <= dma_next_addr;
      dma_ax_len  <= {{(LEN_W - BURST_W) {1'b0}}, dma_len - 1'b1};
    end
    if (start) begin
      dma_second_addr  <= addr1;
      dma_second_beats <= beats1;
    end
  end

  // region walk and outstanding count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_ax_valid <= 1'b0;
      dma_next_addr <= {ADDR_W{1'b0}};
      dma_rem <= {BEATS_W{1'b0}};
      dma_second_pending <= 1'b0;
      dma_out <= {OUT_W{1'b0}};
    end else begin
      if (start) begin
        dma_next_addr <= addr0;
        dma_rem <= beats0;
        dma_second_pending <= (beats1 != {BEATS_W{1'b0}});
      end else if (dma_launch) begin
        if (dma_region_end && dma_second_pending) begin
          dma_next_addr <= dma_second_addr;
          dma_rem <= dma_second_beats;
          dma_second_pending <= 1'b0;
        end else begin
          dma_next_addr <= dma_next_addr + dma_len_bytes;
          dma_rem <= dma_rem - {{(BEATS_W - BURST_W) {1'b0}}, dma_len};
        end
      end

      if (dma_launch) dma_ax_valid <= 1'b1;
      else if (ax_ready) dma_ax_valid <= 1'b0;

      if (dma_launch && !retire) dma_out <= dma_out + 1'b1;
      else if (!dma_launch && retire) dma_out <= dma_out - 1'b1;
    end
  end

endmodule
