module ust_ram_2r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 48,
    parameter ADDR_REG = 0
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd0_en,
    rd0_addr,
    rd0_data,
    rd1_en,
    rd1_addr,
    rd1_data
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // data bits behind each copy of a registered read address
  localparam SLICE_W = 16;
  localparam COPIES = (WIDTH + SLICE_W - 1) / SLICE_W;

  input clk;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd0_en;
  input [ADDR_W-1:0] rd0_addr;
  output [WIDTH-1:0] rd0_data;
  input rd1_en;
  input [ADDR_W-1:0] rd1_addr;
  output [WIDTH-1:0] rd1_data;

  // no macro has two read ports, so this one is always flops
  reg [WIDTH-1:0] flop_mem[0:DEPTH-1];

  // words past the end of a short array read as zero
  wire [WIDTH-1:0] flop_words[0:(1<<ADDR_W)-1];
  genvar word;
  generate
    for (word = 0; word < (1 << ADDR_W); word = word + 1) begin : g_word
      if (word < DEPTH) begin : g_stored
        assign flop_words[word] = flop_mem[word];
      end else begin : g_past_end
        assign flop_words[word] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (wr_en) begin
      flop_mem[wr_addr] <= wr_data;
    end
  end

  genvar copy;
  generate
    if (ADDR_REG == 0) begin : g_data_reg
      reg [WIDTH-1:0] flop_rd0_data;
      reg [WIDTH-1:0] flop_rd1_data;

      // the reads sample the array before the write of the same edge lands
      always @(posedge clk) begin
        if (rd0_en) begin
          flop_rd0_data <= flop_words[rd0_addr];
        end
        if (rd1_en) begin
          flop_rd1_data <= flop_words[rd1_addr];
        end
      end

      assign rd0_data = flop_rd0_data;
      assign rd1_data = flop_rd1_data;
    end else begin : g_addr_reg
      // The words are selected after the address registers, which are copied for each slice of
      // the data to keep their fan-out low. Keep stops synthesis from merging the copies.
      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        localparam LO = copy * SLICE_W;
        localparam HI = (LO + SLICE_W < WIDTH) ? LO + SLICE_W : WIDTH;
        (* keep *)reg [ADDR_W-1:0] copy_rd0_addr;
        (* keep *)reg [ADDR_W-1:0] copy_rd1_addr;

        always @(posedge clk) begin
          if (rd0_en) begin
            copy_rd0_addr <= rd0_addr;
          end
          if (rd1_en) begin
            copy_rd1_addr <= rd1_addr;
          end
        end

        assign rd0_data[HI-1:LO] = flop_words[copy_rd0_addr][HI-1:LO];
        assign rd1_data[HI-1:LO] = flop_words[copy_rd1_addr][HI-1:LO];
      end
    end
  endgenerate

endmodule
