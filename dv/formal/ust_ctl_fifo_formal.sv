module ust_ctl_fifo_formal (
    clk,
    push,
    push_data,
    pop,
    mark,
    probe
);
  parameter WIDTH = 26;
  parameter DEPTH = 32;
  parameter PTR_W = 5;

  input clk;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  input mark;
  input [PTR_W-1:0] probe;

  // reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [WIDTH-1:0] head;
  wire [PTR_W:0] level;
  wire full;
  wire empty;

  ust_ctl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .head(head),
      .level(level),
      .full(full),
      .empty(empty)
  );

  // reference level
  reg [PTR_W:0] ref_level;
  wire ref_push = push && (ref_level != DEPTH);
  wire ref_pop = pop && (ref_level != 0);

  always @(posedge clk) begin
    if (!rst_n) ref_level <= 0;
    else ref_level <= ref_level + ref_push - ref_pop;
  end

  // tracked entry, picked by mark among the accepted pushes
  reg track_live;
  reg track_gone;
  reg [WIDTH-1:0] track_data;
  reg [PTR_W:0] track_ahead;
  reg [PTR_W+1:0] track_pops;
  wire track_take = !track_live && !track_gone && mark && ref_push;
  wire track_out = track_live && ref_pop && (track_ahead == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_live <= 1'b0;
      track_gone <= 1'b0;
      track_pops <= 0;
    end else begin
      if (track_take) begin
        track_live  <= 1'b1;
        track_data  <= push_data;
        track_ahead <= ref_level - ref_pop;
        track_pops  <= 0;
      end else if (track_out) begin
        track_live <= 1'b0;
        track_gone <= 1'b1;
      end else if (track_live && ref_pop) begin
        track_ahead <= track_ahead - 1'b1;
      end
      if (track_live && pop) track_pops <= track_pops + 1'b1;
    end
  end

  // refused push, sampled at a free index
  reg refused_q;
  reg popped_q;
  reg [PTR_W-1:0] probe_q;
  reg [WIDTH-1:0] probe_entry_q;
  reg [PTR_W:0] level_q;
  wire [PTR_W-1:0] track_slot = dut.rd_ptr + track_ahead[PTR_W-1:0];

  always @(posedge clk) begin
    refused_q <= rst_n && push && full;
    popped_q <= pop && !empty;
    probe_q <= probe;
    probe_entry_q <= dut.entry[probe];
    level_q <= level;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // level in range and flags consistent
      a_level : assert (level == ref_level && level <= DEPTH);
      a_full : assert (full == (level == DEPTH));
      a_empty : assert (empty == (level == 0));

      // the tracked entry leaves after every older entry, with its value, and once
      a_order : assert (!track_out || head == track_data);
      a_ahead : assert (!track_live || track_ahead < level);
      a_bound : assert (!track_live || track_pops + track_ahead < DEPTH);

      // a refused push writes no entry and moves no pointer
      a_refused_entry : assert (!refused_q || dut.entry[probe_q] == probe_entry_q);
      a_refused_level : assert (!refused_q || level == level_q - popped_q);

`ifndef FORMAL_NO_HELPERS
      // induction helpers
      a_ptrs : assert (dut.wr_ptr == dut.rd_ptr + level[PTR_W-1:0]);
      a_slot : assert (!track_live || dut.entry[track_slot] == track_data);
      a_gone : assert (!(track_live && track_gone));
`endif
    end
  end

  // reachability of the checked cases
  always @(posedge clk) begin
    if (rst_n) begin
      c_refused : cover (refused_q && !popped_q && track_live);
      c_order : cover (track_out && track_pops > 2);
    end
  end

endmodule
