module ust_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_REG = 0
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // arrays above this size go to a macro
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;

  // data bits behind each copy of a registered read address
  localparam SLICE_W = 16;
  localparam COPIES = (WIDTH + SLICE_W - 1) / SLICE_W;

  // macro candidates, areas in um^2 from the Liberty files
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;
  localparam KINDS = 3;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_depth = 128;
        KIND_64X64: kind_depth = 64;
        KIND_32X46: kind_depth = 32;
        default: kind_depth = 1;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_width = 64;
        KIND_64X64: kind_width = 64;
        KIND_32X46: kind_width = 46;
        default: kind_width = 1;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_area = 275;
        KIND_64X64: kind_area = 229;
        KIND_32X46: kind_area = 82;
        default: kind_area = 1000000;
      endcase
    end
  endfunction

  function integer kind_cost;
    input integer kind;
    begin
      kind_cost = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
    end
  endfunction

  function integer best_kind;
    input integer first;
    integer kind;
    begin
      best_kind = first;
      for (kind = first + 1; kind < KINDS; kind = kind + 1) begin
        if (kind_cost(kind) < kind_cost(best_kind)) best_kind = kind;
      end
    end
  endfunction

  input clk;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

  generate
    if (USE_MACRO != 0 && ADDR_REG != 0) begin : g_bad_kind
      // a macro returns the word from before a write of the same edge, which ADDR_REG does not
      ust_ram_1r1w_addr_reg_needs_flops u_error ();
    end

    if (USE_MACRO == 0) begin : g_flop
      reg [WIDTH-1:0] flop_mem[0:DEPTH-1];

      // words past the end of a short array read as zero
      wire [WIDTH-1:0] flop_words[0:(1<<ADDR_W)-1];
      genvar word;
      for (word = 0; word < (1 << ADDR_W); word = word + 1) begin : g_word
        if (word < DEPTH) begin : g_stored
          assign flop_words[word] = flop_mem[word];
        end else begin : g_past_end
          assign flop_words[word] = {WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          flop_mem[wr_addr] <= wr_data;
        end
      end

      if (ADDR_REG == 0) begin : g_data_reg
        reg [WIDTH-1:0] flop_rdata;

        // the read samples the array before the write of the same edge lands
        always @(posedge clk) begin
          if (rd_en) begin
            flop_rdata <= flop_words[rd_addr];
          end
        end

        assign rd_data = flop_rdata;
      end else begin : g_addr_reg
        // The word is selected after the address register, which is copied for each slice of
        // the data to keep its fan-out low. Keep stops synthesis from merging the copies.
        genvar copy;
        for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
          localparam LO = copy * SLICE_W;
          localparam HI = (LO + SLICE_W < WIDTH) ? LO + SLICE_W : WIDTH;
          (* keep *) reg [ADDR_W-1:0] copy_addr;

          always @(posedge clk) begin
            if (rd_en) begin
              copy_addr <= rd_addr;
            end
          end

          assign rd_data[HI-1:LO] = flop_words[copy_addr][HI-1:LO];
        end
      end
    end else begin : g_macro
      localparam KIND = best_kind(0);
      localparam MACRO_DEPTH = kind_depth(KIND);
      localparam MACRO_WIDTH = kind_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [ROW_W-1:0] macro_wr_row;
      wire [ROW_W-1:0] macro_rd_row;
      wire [PAD_W-1:0] macro_wr_data;
      wire [(1<<ROW_W)*PAD_W-1:0] macro_rd_data;
      reg [ROW_W-1:0] macro_rd_row_s1;

      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign macro_wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign macro_wr_row  = {ROW_W{1'b0}};
        assign macro_rd_row  = {ROW_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign macro_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_nopad
        assign macro_wr_data = wr_data;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          macro_rd_row_s1 <= macro_rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en = wr_en && (macro_wr_row == row);
        wire row_rd_en = rd_en && (macro_rd_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] col_wr_data = macro_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] col_wr_mask = {MACRO_WIDTH{1'b1}};
          wire [MACRO_WIDTH-1:0] col_rd_data;
          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(macro_wr_addr),
                .wdata_in(col_wr_data),
                .wmask_in(col_wr_mask),
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(macro_rd_addr),
                .rdata_out(col_rd_data)
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(macro_wr_addr),
                .wdata_in(col_wr_data),
                .wmask_in(col_wr_mask),
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(macro_rd_addr),
                .rdata_out(col_rd_data)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(macro_wr_addr),
                .wdata_in(col_wr_data),
                .wmask_in(col_wr_mask),
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(macro_rd_addr),
                .rdata_out(col_rd_data)
            );
          end
          assign macro_rd_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = col_rd_data;
        end
      end

      if ((1 << ROW_W) > ROWS) begin : g_spare
        assign macro_rd_data[(1<<ROW_W)*PAD_W-1:ROWS*PAD_W] = {((1 << ROW_W) - ROWS) * PAD_W{1'b0}};
      end

      assign rd_data = macro_rd_data[macro_rd_row_s1*PAD_W+:WIDTH];
    end
  endgenerate

endmodule
