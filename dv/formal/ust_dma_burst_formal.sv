module ust_dma_burst_formal (
    clk,
    start,
    addr0,
    beats0,
    addr1,
    beats1,
    ax_ready,
    retire
);
  `include "ust_build.vh"

  localparam BEAT_BYTES = UST_AXI_DW / 8;
  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam OUT_MAX = 8;
  // fair slave: ready within READY_WAIT cycles, a burst retired at least every RETIRE_WAIT cycles
  localparam READY_WAIT = 2;
  localparam RETIRE_WAIT = 4;
  // progress bounds that are proved under the fair slave
  localparam ISSUE_BOUND = 7;
  localparam DRAIN_BOUND = OUT_MAX * RETIRE_WAIT + READY_WAIT + 2;

  input clk;
  input start;
  input [31:0] addr0;
  input [10:0] beats0;
  input [31:0] addr1;
  input [10:0] beats1;
  input ax_ready;
  input retire;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire ax_valid;
  wire [31:0] ax_addr;
  wire [7:0] ax_len;
  wire idle;

  ust_dma_burst dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .addr0(addr0),
      .beats0(beats0),
      .addr1(addr1),
      .beats1(beats1),
      .ax_valid(ax_valid),
      .ax_ready(ax_ready),
      .ax_addr(ax_addr),
      .ax_len(ax_len),
      .retire(retire),
      .idle(idle)
  );

  wire ax_fire = ax_valid && ax_ready;
  wire [4:0] ax_beats = ax_len[4:0] + 5'd1;
  wire [12:0] ax_end = {1'b0, ax_addr[11:0]} + ({8'd0, ax_beats} << BEAT_SHIFT);

  // bursts issued and not yet retired
  reg [4:0] out;
  always @(posedge clk) begin
    if (!rst_n) out <= 0;
    else out <= out + ax_fire - retire;
  end

  // commands come from ust_dma, one at a time, at beat-aligned addresses
  always @(*) begin
    if (rst_n) begin
      m_start_idle : assume (!start || idle);
      m_start_beats : assume (!start || beats0 != 0);
      m_start_align : assume (!start || (addr0[BEAT_SHIFT-1:0] == 0 && addr1[BEAT_SHIFT-1:0] == 0));
      m_retire : assume (!retire || out != 0);
    end
  end

`ifdef FAIR
  reg [2:0] ready_wait;
  reg [3:0] retire_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_wait  <= 0;
      retire_wait <= 0;
    end else begin
      ready_wait  <= (ax_valid && !ax_ready) ? ready_wait + 1'b1 : 3'd0;
      retire_wait <= (out != 0 && !retire) ? retire_wait + 1'b1 : 4'd0;
    end
  end
  always @(*) begin
    if (rst_n) begin
      m_ready_fair : assume (!(ax_valid && ready_wait == READY_WAIT) || ax_ready);
      m_retire_fair : assume (!(out != 0 && retire_wait == RETIRE_WAIT - 1) || retire);
    end
  end

  // cycles without an address taken while work remains, and cycles from the last address to idle
  wire work = dut.dma_rem != 0 || dut.dma_second_pending || ax_valid;
  reg [5:0] issue_wait;
  reg [5:0] drain_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_wait <= 0;
      drain_wait <= 0;
    end else begin
      issue_wait <= (work && !ax_fire) ? issue_wait + 1'b1 : 6'd0;
      drain_wait <= (!work && !idle) ? drain_wait + 1'b1 : 6'd0;
    end
  end
  always @(posedge clk) begin
    if (rst_n) begin
      a_issue_bound : assert (issue_wait < ISSUE_BOUND);
      a_drain_bound : assert (drain_wait < DRAIN_BOUND);
      a_h_ready : assert (ready_wait <= READY_WAIT && (ax_valid || ready_wait == 0));
      a_h_retire : assert (retire_wait < RETIRE_WAIT && (out != 0 || retire_wait == 0));
    end
  end
`endif

  // reference walk of the two regions
  reg live;
  reg second;
  reg [10:0] owed0;
  reg [10:0] owed1;
  reg [31:0] next_addr;
  reg [31:0] second_addr;
  wire [10:0] owed = second ? owed1 : owed0;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
      second <= 1'b0;
      owed0 <= 0;
      owed1 <= 0;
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
        if (!second) owed0 <= owed0 - ax_beats;
        else owed1 <= owed1 - ax_beats;
        if (!second && owed0 == ax_beats && owed1 != 0) begin
          second <= 1'b1;
          next_addr <= second_addr;
        end else begin
          next_addr <= ax_addr + ({27'd0, ax_beats} << BEAT_SHIFT);
        end
      end
    end
  end

  // burst waiting for ready
  wire [10:0] pend = ax_valid ? {6'd0, ax_beats} : 11'd0;
  wire [31:0] pend_next = ax_valid ? ax_addr + ({27'd0, ax_beats} << BEAT_SHIFT) : next_addr;
  wire switching = ax_valid && !second && owed0 == {6'd0, ax_beats} && owed1 != 0;

  // address held until taken
  reg hold_q;
  reg [31:0] addr_q;
  reg [7:0] len_q;
  always @(posedge clk) begin
    hold_q <= rst_n && ax_valid && !ax_ready;
    addr_q <= ax_addr;
    len_q  <= ax_len;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_out : assert (out <= OUT_MAX);
      a_len : assert (!ax_valid || ax_len < 8'd16);
      a_page : assert (!ax_valid || ax_end <= 13'd4096);
      a_hold : assert (!hold_q || (ax_valid && ax_addr == addr_q && ax_len == len_q));
      a_walk : assert (!ax_valid || (live && ax_addr == next_addr && {6'd0, ax_beats} <= owed));
      a_all : assert (!(live && idle) || (owed0 == 0 && owed1 == 0 && out == 0));
      a_idle : assert (!idle || !ax_valid);

`ifndef FORMAL_NO_HELPERS
      // induction helpers, the unit leads the reference by the burst waiting for ready
      a_h_out : assert (dut.dma_out == out + ax_valid && dut.dma_out <= OUT_MAX);
      a_h_idle : assert (live || (dut.dma_rem == 0 && !dut.dma_second_pending && !ax_valid));
      a_h_align : assert (dut.dma_next_addr[BEAT_SHIFT-1:0] == 0 && (!ax_valid ||
          ax_addr[BEAT_SHIFT-1:0] == 0) && (!live || (next_addr[BEAT_SHIFT-1:0] == 0 &&
          second_addr[BEAT_SHIFT-1:0] == 0)));
      a_h_second_addr : assert (!live || dut.dma_second_addr == second_addr);
      a_h_first : assert (!(live && !second && !switching) || (dut.dma_rem == owed0 - pend &&
          dut.dma_second_pending == (owed1 != 0) && (owed1 == 0 || dut.dma_second_beats == owed1) &&
          dut.dma_next_addr == pend_next));
      a_h_switch : assert (!(live && switching) || (dut.dma_rem == owed1 &&
          !dut.dma_second_pending && dut.dma_next_addr == second_addr));
      a_h_second : assert (!(live && second) || (dut.dma_rem == owed1 - pend &&
          !dut.dma_second_pending && dut.dma_next_addr == pend_next && owed0 == 0));
`endif
    end
  end

endmodule
