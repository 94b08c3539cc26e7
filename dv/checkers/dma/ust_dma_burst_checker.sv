module ust_dma_burst_checker (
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
    idle,
    dma_rem,
    dma_second_pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_BYTES = UST_AXI_DW / 8;
  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam OUT_MAX = 8;
  localparam READY_WAIT = 2;
  localparam RETIRE_WAIT = 4;
  localparam ISSUE_BOUND = 7;
  localparam DRAIN_BOUND = OUT_MAX * RETIRE_WAIT + READY_WAIT + 2;

  input clk;
  input rst_n;
  input start;
  input [31:0] addr0;
  input [10:0] beats0;
  input [31:0] addr1;
  input [10:0] beats1;
  input ax_valid;
  input ax_ready;
  input [31:0] ax_addr;
  input [7:0] ax_len;
  input retire;
  input idle;
  input [10:0] dma_rem;
  input dma_second_pending;

  wire ax_fire = ax_valid && ax_ready;
  wire [4:0] ax_beats = ax_len[4:0] + 5'd1;
  wire [12:0] ax_end = {1'b0, ax_addr[11:0]} + ({8'd0, ax_beats} << BEAT_SHIFT);

  // bursts taken and not yet retired
  logic [4:0] out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out <= '0;
    else out <= out + ax_fire - retire;
  end

  // commands from ust_dma, one at a time at beat-aligned addresses
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle)
  else $error("ust_dma_burst: start while busy");
  a_start_shape :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> beats0 != 0 &&
      addr0[BEAT_SHIFT-1:0] == 0 && addr1[BEAT_SHIFT-1:0] == 0)
  else $error("ust_dma_burst: empty first region or unaligned start");
  a_retire_owed :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> out != 0)
  else $error("ust_dma_burst: retirement with no burst outstanding");

  // reference walk of the two regions
  logic live;
  logic second;
  logic [10:0] owed0;
  logic [10:0] owed1;
  logic [31:0] next_addr;
  logic [31:0] second_addr;
  wire [10:0] owed = second ? owed1 : owed0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      second <= 1'b0;
      owed0 <= '0;
      owed1 <= '0;
      next_addr <= '0;
      second_addr <= '0;
    end else if (start) begin
      live <= 1'b1;
      second <= 1'b0;
      owed0 <= beats0;
      owed1 <= beats1;
      next_addr <= addr0;
      second_addr <= addr1;
    end else begin
      if (idle) live <= 1'b0;
      if (ax_fire) begin
        if (!second) owed0 <= owed0 - {6'd0, ax_beats};
        else owed1 <= owed1 - {6'd0, ax_beats};
        if (!second && owed0 == {6'd0, ax_beats} && owed1 != 0) begin
          second <= 1'b1;
          next_addr <= second_addr;
        end else begin
          next_addr <= ax_addr + ({27'd0, ax_beats} << BEAT_SHIFT);
        end
      end
    end
  end

  // burst limits
  a_out :
  assert property (@(posedge clk) disable iff (!rst_n) out <= OUT_MAX)
  else $error("ust_dma_burst: %0d bursts outstanding", out);
  a_len :
  assert property (@(posedge clk) disable iff (!rst_n) ax_valid |-> ax_len < 8'd16)
  else $error("ust_dma_burst: burst of %0d beats", ax_len + 1);
  a_page :
  assert property (@(posedge clk) disable iff (!rst_n) ax_valid |-> ax_end <= 13'd4096)
  else $error("ust_dma_burst: burst at %h crosses 4 KB", ax_addr);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ax_valid && !ax_ready |=>
      ax_valid && $stable(ax_addr) && $stable(ax_len))
  else $error("ust_dma_burst: address dropped or changed before ready");

  // the regions are covered in order and exactly, and idle means all retired
  a_walk :
  assert property (@(posedge clk) disable iff (!rst_n) ax_valid |->
      live && ax_addr == next_addr && {6'd0, ax_beats} <= owed)
  else $error("ust_dma_burst: burst at %h, expected %h with %0d beats owed", ax_addr, next_addr,
      owed);
  a_all :
  assert property (@(posedge clk) disable iff (!rst_n) live && idle |->
      owed0 == 0 && owed1 == 0 && out == 0)
  else $error("ust_dma_burst: idle with %0d and %0d beats owed, %0d bursts out", owed0, owed1, out);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !ax_valid)
  else $error("ust_dma_burst: idle with an address pending");

  // fair slave: ready within 2 cycles of valid, a retirement at least every 4 cycles
  logic [2:0] ready_wait;
  logic [2:0] retire_wait;
  wire ready_late = ax_valid && !ax_ready && ready_wait == READY_WAIT;
  wire retire_late = out != 0 && !retire && retire_wait == RETIRE_WAIT - 1;
  wire unfair = ready_late || retire_late;

  // the waits stop at their limits, so a slave that stays late stays unfair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait  <= '0;
      retire_wait <= '0;
    end else begin
      if (!ax_valid || ax_ready) ready_wait <= '0;
      else if (!ready_late) ready_wait <= ready_wait + 1'b1;
      if (out == 0 || retire) retire_wait <= '0;
      else if (!retire_late) retire_wait <= retire_wait + 1'b1;
    end
  end

  // The proof assumes a fair slave from reset on, and the testbench's memory stalls longer
  // (a 16-beat burst alone holds off its retirement for 16 cycles). Each wait below therefore
  // restarts at a cycle the slave breaks the fairness rule, so the bounds are checked only over
  // stretches in which the slave is fair.
  wire work = dma_rem != 0 || dma_second_pending || ax_valid;
  logic [5:0] issue_wait;
  logic [5:0] drain_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait <= '0;
      drain_wait <= '0;
    end else begin
      issue_wait <= (work && !ax_fire && !unfair) ? issue_wait + 1'b1 : 6'd0;
      drain_wait <= (!work && !idle && !unfair) ? drain_wait + 1'b1 : 6'd0;
    end
  end

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue_wait < ISSUE_BOUND)
  else $error("ust_dma_burst: no address taken for %0d fair cycles", $sampled(issue_wait));
  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_wait < DRAIN_BOUND)
  else $error("ust_dma_burst: not idle %0d fair cycles after the last address",
      $sampled(drain_wait));

  // longest fair waits seen, for the log
  logic [5:0] seen_issue_wait;
  logic [5:0] seen_drain_wait;

  always @(posedge clk) begin
    if (rst_n && issue_wait > seen_issue_wait) seen_issue_wait <= issue_wait;
    if (rst_n && drain_wait > seen_drain_wait) seen_drain_wait <= drain_wait;
  end

  initial begin
    seen_issue_wait = 0;
    seen_drain_wait = 0;
  end

  final
    $display("%m: longest fair waits %0d of %0d to issue, %0d of %0d to drain", seen_issue_wait,
        ISSUE_BOUND, seen_drain_wait, DRAIN_BOUND);

endmodule
