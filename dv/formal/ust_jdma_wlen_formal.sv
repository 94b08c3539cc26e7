module ust_jdma_wlen_formal (
    clk,
    aw_valid,
    aw_ready,
    aw_len,
    w_data_ready,
    w_ready,
    b_valid,
    mark
);
  localparam OUT_MAX = 8;

  input clk;
  input aw_valid;
  input aw_ready;
  input [7:0] aw_len;
  input w_data_ready;
  input w_ready;
  input b_valid;
  input mark;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire w_open;
  wire w_last;
  wire w_valid = w_open && w_data_ready;
  wire w_fire = w_valid && w_ready;

  ust_jdma_wlen dut (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_len(aw_len),
      .w_fire(w_fire),
      .w_open(w_open),
      .w_last(w_last)
  );

  // reference: bursts shown, W bursts completed, B responses owed
  reg aw_hold_q;
  reg aw_new_q;
  reg [7:0] len_q;
  reg [4:0] shown;
  reg [4:0] b_owed;
  wire aw_new = aw_valid && !aw_hold_q;
  wire b_fire = b_valid && b_owed != 0;

  // the address side as the burst generator drives it: held until taken, at most 16 beats, and
  // at most eight bursts between their address and their B response
  always @(*) begin
    if (rst_n) begin
      m_hold : assume (!aw_hold_q || (aw_valid && aw_len == len_q));
      m_len : assume (!aw_valid || aw_len < 16);
      m_out : assume (!aw_new || shown < OUT_MAX);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_q <= 1'b0;
      aw_new_q <= 1'b0;
      shown <= 0;
      b_owed <= 0;
    end else begin
      aw_hold_q <= aw_valid && !aw_ready;
      aw_new_q <= aw_new;
      shown <= shown + aw_new - b_fire;
      b_owed <= b_owed + (w_fire && w_last) - b_fire;
    end
    len_q <= aw_len;
  end

  // one tracked burst: its W beats come after those of every older burst and end with WLAST on
  // exactly its length
  reg track_live;
  reg track_head;
  reg [4:0] track_ahead;
  reg [3:0] track_len;
  reg [4:0] track_beats;
  wire track_take = !track_live && mark && aw_new;
  wire track_w = track_live && track_head && w_fire;
  wire [4:0] open_after = dut.len_count - (w_fire && w_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_live <= 1'b0;
      track_head <= 1'b0;
    end else if (track_take) begin
      track_live  <= 1'b1;
      track_len   <= aw_len[3:0];
      track_ahead <= open_after;
      track_head  <= open_after == 0;
      track_beats <= 0;
    end else if (track_live) begin
      if (track_w) begin
        track_beats <= track_beats + 1'b1;
        if (w_last) track_live <= 1'b0;
      end else if (w_fire && w_last) begin
        track_ahead <= track_ahead - 1'b1;
        if (track_ahead == 1) track_head <= 1'b1;
      end
    end
  end

  // W beats still owed, per entry of the length FIFO, kept by a FIFO of the harness's own that
  // retires a burst when its last owed beat is sent
  reg [4:0] owed[0:OUT_MAX-1];
  reg [2:0] owed_wr;
  reg [2:0] owed_rd;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_wr <= 0;
      owed_rd <= 0;
      for (i = 0; i < OUT_MAX; i = i + 1) owed[i] <= 0;
    end else begin
      if (w_fire) begin
        owed[owed_rd] <= owed[owed_rd] - 1'b1;
        if (owed[owed_rd] == 1) owed_rd <= owed_rd + 1'b1;
      end
      if (aw_new) begin
        owed[owed_wr] <= aw_len[3:0] + 1'b1;
        owed_wr <= owed_wr + 1'b1;
      end
    end
  end

  reg owed_none;
  always @(*) begin
    owed_none = 1'b1;
    for (i = 0; i < OUT_MAX; i = i + 1) owed_none = owed_none && owed[i] == 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // at most eight W bursts open, none without its address
      a_open : assert (dut.len_count <= OUT_MAX);
      a_open_match : assert (dut.len_count == shown - b_owed);
      // the tracked burst gets exactly its length in beats, WLAST on the last
      a_tracked_last : assert (!track_w || (w_last == (track_beats[3:0] == track_len)));
      // W never waits for AWREADY: a shown address opens its W burst in the next cycle
      a_w_open : assert (!aw_new_q || w_open);

`ifdef FORMAL_BEATS
      // no W beat beyond the beats of the addresses shown, each sent for the oldest burst that
      // still owes one, and none owed once W is closed
      a_beats : assert (!w_fire || owed[owed_rd] != 0);
      a_idle_beats : assert (w_open || owed_none);
`endif

`ifndef FORMAL_NO_HELPERS
      a_h_owed : assert (b_owed <= shown && shown <= OUT_MAX);
      a_h_ptrs : assert (dut.len_wr == dut.len_rd + dut.len_count[2:0]);
      a_h_beat : assert (!w_open || dut.w_beat <= dut.len_entry[dut.len_rd]);
      a_h_idle : assert (dut.len_count != 0 || dut.w_beat == 0);
      a_h_shown : assert (dut.aw_shown == aw_hold_q);
      a_h_ahead : assert (!track_live || track_ahead < dut.len_count);
      a_h_head : assert (!track_live || track_head == (track_ahead == 0));
      a_h_track_len :
      assert (!track_live || dut.len_entry[dut.len_rd+track_ahead[2:0]] == track_len);
      a_h_track_beat : assert (!(track_live && track_head) || dut.w_beat == track_beats[3:0]);
      a_h_track_beats : assert (!track_live || track_beats <= track_len);
      a_h_track_wait : assert (!track_live || track_head || track_beats == 0);
`endif
    end
  end

`ifdef FORMAL_BEATS
  // each entry owes its length less the beats sent, and a free entry owes none
  genvar slot;
  generate
    for (slot = 0; slot < OUT_MAX; slot = slot + 1) begin : g_owed
      wire [2:0] behind = slot - dut.len_rd;
      wire live = behind < dut.len_count;
      wire [4:0] left = dut.len_entry[slot] + 1'b1 - ((slot == dut.len_rd) ? dut.w_beat : 4'd0);
      always @(posedge clk) begin
        if (rst_n) a_h_owed_entry : assert (owed[slot] == (live ? left : 5'd0));
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      a_h_owed_ptrs : assert (owed_wr == dut.len_wr && owed_rd == dut.len_rd);
    end
  end
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      c_three_open : cover (dut.len_count == 3 && w_fire && w_last);
      c_tracked : cover (track_w && w_last && track_len == 7);
    end
  end

endmodule
