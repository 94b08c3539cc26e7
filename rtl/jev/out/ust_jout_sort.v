module ust_jout_sort (
    clk,
    rst_n,
    clear,
    insert_valid,
    insert_sigma,
    insert_inv,
    insert_col,
    insert_vexp,
    sigma_list,
    inv_list,
    order,
    vexp_list
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = UST_JEV_COLS;
  localparam MAG_W = UST_WIDE_W - 1;

  input clk;
  input rst_n;
  input clear;
  input insert_valid;
  input [MAG_W-1:0] insert_sigma;
  input [UST_WIDE_W-1:0] insert_inv;
  input [UST_JEV_COL_W-1:0] insert_col;
  input [UST_BF_EXP_W-1:0] insert_vexp;
  output [UST_JEV_LIST_W-1:0] sigma_list;
  output [UST_JEV_LIST_W-1:0] inv_list;
  output [UST_JEV_ORDER_W-1:0] order;
  output [UST_JEV_VEXP_W-1:0] vexp_list;

  // entries held in rank order; positive wide values compare as unsigned integers
  reg [UST_JEV_DIM_W-1:0] sort_count;
  reg [MAG_W-1:0] sort_sigma[0:ENTRIES-1];
  reg [UST_WIDE_W-1:0] sort_inv[0:ENTRIES-1];
  reg [UST_JEV_COL_W-1:0] sort_col[0:ENTRIES-1];
  reg [UST_BF_EXP_W-1:0] sort_vexp[0:ENTRIES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_count <= {UST_JEV_DIM_W{1'b0}};
    end else if (clear) begin
      sort_count <= {UST_JEV_DIM_W{1'b0}};
    end else if (insert_valid) begin
      sort_count <= sort_count + 1'b1;
    end
  end

  // the new entry goes before every entry that it beats: a larger sigma, or an equal sigma
  // and a lower column index; empty entries are always beaten
  wire [ENTRIES-1:0] sort_beats;

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire sort_empty = (i >= sort_count);
      assign sort_beats[i] = sort_empty || (insert_sigma > sort_sigma[i]) ||
          (insert_sigma == sort_sigma[i] && insert_col < sort_col[i]);

      wire sort_take_new = sort_beats[i] && (i == 0 || !sort_beats[(i>0)?i-1 : 0]);

      always @(posedge clk) begin
        if (clear) begin
          sort_sigma[i] <= {MAG_W{1'b0}};
          sort_inv[i]   <= UST_WIDE_ZERO;
          sort_col[i]   <= {UST_JEV_COL_W{1'b0}};
          sort_vexp[i]  <= {UST_BF_EXP_W{1'b0}};
        end else if (insert_valid && sort_take_new) begin
          sort_sigma[i] <= insert_sigma;
          sort_inv[i]   <= insert_inv;
          sort_col[i]   <= insert_col;
          sort_vexp[i]  <= insert_vexp;
        end else if (insert_valid && sort_beats[i] && i > 0) begin
          sort_sigma[i] <= sort_sigma[(i>0)?i-1 : 0];
          sort_inv[i]   <= sort_inv[(i>0)?i-1 : 0];
          sort_col[i]   <= sort_col[(i>0)?i-1 : 0];
          sort_vexp[i]  <= sort_vexp[(i>0)?i-1 : 0];
        end
      end

      assign sigma_list[UST_WIDE_W*i+:UST_WIDE_W] = {1'b0, sort_sigma[i]};
      assign inv_list[UST_WIDE_W*i+:UST_WIDE_W] = sort_inv[i];
      assign order[UST_JEV_COL_W*i+:UST_JEV_COL_W] = sort_col[i];
      assign vexp_list[UST_BF_EXP_W*i+:UST_BF_EXP_W] = sort_vexp[i];
    end
  endgenerate

endmodule
