module ust_mac_seq (
    clk,
    rst_n,
    mac_seq_start,
    mac_op_q,
    mac_hbuf_q,
    mac_vbuf_q,
    ctl_job_m,
    ctl_job_l,
    ctl_job_n,
    ctl_user_nrx,
    ctl_user_row0,
    ctl_user_layer0,
    ctl_layer_user,
    mac_bank_busy,
    mac_mema_req,
    mac_mema_region,
    mac_mema_buf,
    mac_mema_col,
    mac_mema_major,
    mac_mema_minor,
    mac_mems_req,
    mac_mems_region,
    mac_mems_buf,
    mac_mems_col,
    mac_mems_major,
    mac_mems_minor,
    mac_t_req,
    mac_t_layer,
    mac_t_col,
    mac_x_req,
    mac_x_row,
    mac_x_col,
    mac_seq_busy,
    mac_seq_valid,
    mac_seq_first,
    mac_seq_last,
    mac_seq_slot,
    mac_seq_bank,
    mac_seq_layer,
    mac_seq_base,
    mac_seq_pass,
    mac_seq_claim,
    mac_seq_fam_a,
    mac_seq_groups,
    mac_seq_rows,
    mac_seq_lane_group,
    mac_seq_lane_offset,
    mac_seq_lane_fam_a
);

  // the shared definitions are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = (UST_LANES > 16) ? 5 : (UST_LANES > 8) ? 4 : 3;
  localparam GROUP_W = LANE_W + 1;
  localparam OFFSET_LANES = (UST_L_MAX < UST_LANES) ? UST_L_MAX : UST_LANES;
  localparam OFFSET_W = (OFFSET_LANES > 16) ? 5 : (OFFSET_LANES > 8) ? 4 : 3;
  localparam LMAX_W = (UST_L_MAX > 8) ? 4 : 3;
  localparam KMAX_W = (UST_K_MAX > 8) ? 4 : 3;
  localparam ROW_W = UST_DIM_W + 1;
  localparam TERM_W = 5;
  localparam PASS_W = 8;
  localparam SLOTS = 4;
  localparam NRX_W = 3;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETUP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  input clk;
  input rst_n;
  input mac_seq_start;
  input [2:0] mac_op_q;
  input mac_hbuf_q;
  input mac_vbuf_q;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_l;
  input [UST_DIM_W-1:0] ctl_job_n;
  input [NRX_W*UST_K_MAX-1:0] ctl_user_nrx;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  input [1:0] mac_bank_busy;
  output reg mac_mema_req;
  output reg [2:0] mac_mema_region;
  output reg mac_mema_buf;
  output reg mac_mema_col;
  output reg [UST_IDX_W-1:0] mac_mema_major;
  output reg [UST_IDX_W-1:0] mac_mema_minor;
  output reg mac_mems_req;
  output reg [2:0] mac_mems_region;
  output reg mac_mems_buf;
  output reg mac_mems_col;
  output reg [UST_IDX_W-1:0] mac_mems_major;
  output reg [UST_IDX_W-1:0] mac_mems_minor;
  output reg mac_t_req;
  output reg [UST_LAYER_W-1:0] mac_t_layer;
  output reg [1:0] mac_t_col;
  output reg mac_x_req;
  output reg [UST_LAYER_W-1:0] mac_x_row;
  output reg [UST_LAYER_W-1:0] mac_x_col;
  output mac_seq_busy;
  output reg mac_seq_valid;
  output reg mac_seq_first;
  output reg mac_seq_last;
  output reg [1:0] mac_seq_slot;
  output reg mac_seq_bank;
  output reg [UST_LAYER_W-1:0] mac_seq_layer;
  output reg [UST_IDX_W-1:0] mac_seq_base;
  output reg [PASS_W-1:0] mac_seq_pass;
  output reg mac_seq_claim;
  output reg mac_seq_fam_a;
  output reg [GROUP_W-1:0] mac_seq_groups;
  output reg [UST_DIM_W-1:0] mac_seq_rows;
  output reg [LANE_W*UST_LANES-1:0] mac_seq_lane_group;
  output reg [OFFSET_W*UST_LANES-1:0] mac_seq_lane_offset;
  output [UST_LANES-1:0] mac_seq_lane_fam_a;

  // lane placement for the layer-spanning ops
  function [GROUP_W-1:0] groups_of;
    input [4:0] layers;
    integer k;
    begin
      groups_of = 1;
      for (k = 1; k <= UST_LANES; k = k + 1) begin
        if (k * layers <= UST_LANES) groups_of = k[GROUP_W-1:0];
      end
    end
  endfunction

  function [LANE_W-1:0] group_of_lane;
    input integer lane;
    input [4:0] layers;
    integer k;
    begin
      group_of_lane = 0;
      for (k = 1; k < UST_LANES; k = k + 1) begin
        if (k * layers <= lane) group_of_lane = k[LANE_W-1:0];
      end
    end
  endfunction

  // only the low bits of the group's first lane matter, because the offset is below L
  /* verilator lint_off UNUSEDSIGNAL */
  function [OFFSET_W-1:0] lane_offset;
    input integer lane;
    input [4:0] layers;
    integer first;
    begin
      first = group_of_lane(lane, layers) * layers;
      lane_offset = lane[OFFSET_W-1:0] - first[OFFSET_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [1:0] seq_state;
  assign mac_seq_busy = (seq_state != ST_IDLE);

  wire op_hv = (mac_op_q == UST_MOP_HV);
  wire op_g = (mac_op_q == UST_MOP_G);
  wire op_gram = (mac_op_q == UST_MOP_GRAM);
  wire op_vx = (mac_op_q == UST_MOP_VX);
  wire op_mf = (mac_op_q == UST_MOP_MF);
  wire op_scale = (mac_op_q == UST_MOP_SCALE) || (mac_op_q == UST_MOP_RESCALE);

  wire [4:0] job_layers = ctl_job_l[4:0];

  // rotation position, shared by both families
  reg [1:0] seq_slot;
  reg seq_bank;
  reg [PASS_W-1:0] seq_pass;

  // layer-spanning ops: rows of a pass and the term index m
  reg [ROW_W-1:0] seq_row_base;
  reg [ROW_W-1:0] seq_slot_row;
  reg [UST_DIM_W-1:0] seq_m;
  wire [ROW_W-1:0] seq_pass_rows = {{(ROW_W - GROUP_W - 2) {1'b0}}, mac_seq_groups, 2'b00};
  wire [ROW_W-1:0] seq_next_base = seq_row_base + seq_pass_rows;
  wire a_pass_start = (seq_slot == 2'd0) && (seq_m == {UST_DIM_W{1'b0}});
  // A pass waits at its start until the bank it fills has drained. Within the job limits the
  // bank would drain in time anyway, so the wait only slows short passes with many rows.
  wire a_stall = a_pass_start && mac_bank_busy[seq_bank];
  wire a_slot_valid = (seq_slot_row < {1'b0, mac_seq_rows});
  wire a_last_term = (seq_m == ctl_job_m - 1'b1);

  // slice ops: item iterator over (layer, slice)
  reg [UST_LAYER_W:0] it_layer;
  reg [UST_DIM_W-1:0] it_base;
  reg it_done;
  reg [UST_DIM_W-1:0] it_hrow;
  reg [TERM_W-1:0] it_terms;
  wire [UST_DIM_W-1:0] it_base_inc = it_base + UST_LANES[UST_DIM_W-1:0];
  wire it_wrap = (it_base_inc >= ctl_job_m);
  wire [UST_LAYER_W:0] it_layer_inc = it_layer + 1'b1;

  // per-slot state of the current pass
  reg [SLOTS-1:0] slot_act;
  reg [UST_LAYER_W-1:0] slot_layer[0:SLOTS-1];
  reg [UST_DIM_W-1:0] slot_base[0:SLOTS-1];
  reg [UST_DIM_W-1:0] slot_hrow[0:SLOTS-1];
  reg [TERM_W-1:0] slot_terms[0:SLOTS-1];
  reg [TERM_W-1:0] seq_term;
  reg [TERM_W-1:0] pass_terms;

  wire b_first_term = (seq_term == {TERM_W{1'b0}});
  wire cur_act = b_first_term ? !it_done : slot_act[seq_slot];
  wire [UST_LAYER_W-1:0] cur_layer = b_first_term ? it_layer[UST_LAYER_W-1:0] : slot_layer[seq_slot];
  wire [UST_DIM_W-1:0] cur_base = b_first_term ? it_base : slot_base[seq_slot];
  wire [UST_DIM_W-1:0] cur_hrow = b_first_term ? it_hrow : slot_hrow[seq_slot];
  wire [TERM_W-1:0] cur_terms = b_first_term ? it_terms : slot_terms[seq_slot];
  wire b_valid = cur_act && (seq_term < cur_terms);
  wire b_last = (seq_term == cur_terms - 1'b1);
  wire [TERM_W-1:0] cur_terms_act = cur_act ? cur_terms : {TERM_W{1'b0}};
  wire [TERM_W-1:0] pass_terms_nxt = !b_first_term ? pass_terms :
      (seq_slot == 2'd0) ? cur_terms_act :
      (cur_terms_act > pass_terms) ? cur_terms_act : pass_terms;
  wire b_pass_end = (seq_slot == 2'd3) && (seq_term + 1'b1 >= pass_terms_nxt);
  wire it_advance = b_first_term && !it_done;
  wire it_last_item = it_wrap && (it_layer_inc == ctl_job_l[UST_LAYER_W:0]);
  wire it_done_nxt = it_done || (it_advance && it_last_item);

  // user lookup for the next layer of the iterator
  wire look_setup = (seq_state == ST_SETUP);
  wire [UST_LAYER_W:0] look_layer_raw = look_setup ? {(UST_LAYER_W + 1) {1'b0}} : it_layer_inc;
  wire look_in_range = (look_layer_raw < UST_L_MAX);
  wire [LMAX_W-1:0] look_layer = look_in_range ? look_layer_raw[LMAX_W-1:0] : {LMAX_W{1'b0}};
  wire [UST_USER_W-1:0] look_user_raw = ctl_layer_user[look_layer*UST_USER_W+:UST_USER_W];
  wire [KMAX_W-1:0] look_user = ({1'b0, look_user_raw} < UST_K_MAX) ? look_user_raw[KMAX_W-1:0] : {KMAX_W{1'b0}};
  wire [UST_DIM_W-1:0] look_row0 = ctl_user_row0[look_user*UST_DIM_W+:UST_DIM_W];
  wire [UST_DIM_W-1:0] look_layer0 = ctl_user_layer0[look_user*UST_DIM_W+:UST_DIM_W];
  wire [NRX_W-1:0] look_nrx = ctl_user_nrx[look_user*NRX_W+:NRX_W];
  wire [UST_DIM_W-1:0] look_stream = {{(UST_DIM_W - LMAX_W) {1'b0}}, look_layer} - look_layer0;
  wire [UST_DIM_W-1:0] look_hrow = op_mf ? look_row0 + look_stream : look_row0;
  wire [TERM_W-1:0] look_terms = op_g ? {{(TERM_W - NRX_W) {1'b0}}, look_nrx} :
      op_vx ? ctl_job_l[TERM_W-1:0] : {{(TERM_W - 1) {1'b0}}, 1'b1};

  integer s;
  integer lane;

  // sequencer state and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      seq_slot <= 2'd0;
      seq_bank <= 1'b0;
      seq_pass <= {PASS_W{1'b0}};
      seq_row_base <= {ROW_W{1'b0}};
      seq_slot_row <= {ROW_W{1'b0}};
      seq_m <= {UST_DIM_W{1'b0}};
      seq_term <= {TERM_W{1'b0}};
      pass_terms <= {TERM_W{1'b0}};
      it_layer <= {(UST_LAYER_W + 1) {1'b0}};
      it_base <= {UST_DIM_W{1'b0}};
      it_done <= 1'b1;
      it_hrow <= {UST_DIM_W{1'b0}};
      it_terms <= {TERM_W{1'b0}};
      slot_act <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_layer[s] <= {UST_LAYER_W{1'b0}};
        slot_base[s]  <= {UST_DIM_W{1'b0}};
        slot_hrow[s]  <= {UST_DIM_W{1'b0}};
        slot_terms[s] <= {TERM_W{1'b0}};
      end
      mac_seq_fam_a <= 1'b0;
      mac_seq_groups <= {{(GROUP_W - 1) {1'b0}}, 1'b1};
      mac_seq_rows <= {UST_DIM_W{1'b0}};
      mac_seq_lane_group <= {(LANE_W * UST_LANES) {1'b0}};
      mac_seq_lane_offset <= {(OFFSET_W * UST_LANES) {1'b0}};
    end else begin
      case (seq_state)
        ST_IDLE: begin
          if (mac_seq_start) seq_state <= ST_SETUP;
        end

        ST_SETUP: begin
          seq_state <= ST_RUN;
          seq_slot <= 2'd0;
          seq_bank <= 1'b0;
          seq_pass <= {PASS_W{1'b0}};
          seq_row_base <= {ROW_W{1'b0}};
          seq_slot_row <= {ROW_W{1'b0}};
          seq_m <= {UST_DIM_W{1'b0}};
          seq_term <= {TERM_W{1'b0}};
          pass_terms <= {TERM_W{1'b0}};
          it_layer <= {(UST_LAYER_W + 1) {1'b0}};
          it_base <= {UST_DIM_W{1'b0}};
          it_done <= 1'b0;
          it_hrow <= look_hrow;
          it_terms <= look_terms;
          slot_act <= {SLOTS{1'b0}};
          mac_seq_fam_a <= op_hv || op_gram;
          mac_seq_groups <= groups_of(job_layers);
          mac_seq_rows <= op_hv ? ctl_job_n : ctl_job_l;
          for (lane = 0; lane < UST_LANES; lane = lane + 1) begin
            mac_seq_lane_group[lane*LANE_W+:LANE_W] <= group_of_lane(lane, job_layers);
            mac_seq_lane_offset[lane*OFFSET_W+:OFFSET_W] <= lane_offset(lane, job_layers);
          end
        end

        default: begin
          if (mac_seq_fam_a) begin
            if (!a_stall) begin
              seq_slot <= seq_slot + 1'b1;
              if (seq_slot == 2'd3) begin
                if (a_last_term) begin
                  seq_m <= {UST_DIM_W{1'b0}};
                  seq_row_base <= seq_next_base;
                  seq_slot_row <= seq_next_base;
                  seq_bank <= !seq_bank;
                  seq_pass <= seq_pass + 1'b1;
                  if (seq_next_base >= {1'b0, mac_seq_rows}) seq_state <= ST_IDLE;
                end else begin
                  seq_m <= seq_m + 1'b1;
                  seq_slot_row <= seq_row_base;
                end
              end else begin
                seq_slot_row <= seq_slot_row + {{(ROW_W - GROUP_W) {1'b0}}, mac_seq_groups};
              end
            end
          end else begin
            seq_slot   <= seq_slot + 1'b1;
            pass_terms <= pass_terms_nxt;
            if (b_first_term) begin
              slot_act[seq_slot]   <= cur_act;
              slot_layer[seq_slot] <= cur_layer;
              slot_base[seq_slot]  <= cur_base;
              slot_hrow[seq_slot]  <= cur_hrow;
              slot_terms[seq_slot] <= cur_terms;
            end
            if (it_advance) begin
              it_done <= it_done_nxt;
              if (it_wrap) begin
                it_base  <= {UST_DIM_W{1'b0}};
                it_layer <= it_layer_inc;
                it_hrow  <= look_hrow;
                it_terms <= look_terms;
              end else begin
                it_base <= it_base_inc;
              end
            end
            if (b_pass_end) begin
              seq_term <= {TERM_W{1'b0}};
              seq_bank <= !seq_bank;
              seq_pass <= seq_pass + 1'b1;
              if (it_done_nxt) seq_state <= ST_IDLE;
            end else if (seq_slot == 2'd3) begin
              seq_term <= seq_term + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // issue registers, seen by the memories and the pipeline in the same cycle
  wire run = (seq_state == ST_RUN);
  wire a_issue = run && mac_seq_fam_a && !a_stall && a_slot_valid;
  wire b_issue = run && !mac_seq_fam_a && b_valid;
  wire [UST_IDX_W-1:0] b_term_ext = {{(UST_IDX_W - TERM_W) {1'b0}}, seq_term};
  wire [UST_IDX_W-1:0] b_major = op_vx ? b_term_ext :
      op_scale ? {{(UST_IDX_W - UST_LAYER_W) {1'b0}}, cur_layer} :
      cur_hrow[UST_IDX_W-1:0] + b_term_ext;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_mema_req <= 1'b0;
      mac_mema_region <= UST_RGN_H;
      mac_mema_buf <= 1'b0;
      mac_mema_col <= 1'b0;
      mac_mema_major <= {UST_IDX_W{1'b0}};
      mac_mema_minor <= {UST_IDX_W{1'b0}};
      mac_mems_req <= 1'b0;
      mac_mems_region <= UST_RGN_H;
      mac_mems_buf <= 1'b0;
      mac_mems_col <= 1'b0;
      mac_mems_major <= {UST_IDX_W{1'b0}};
      mac_mems_minor <= {UST_IDX_W{1'b0}};
      mac_t_req <= 1'b0;
      mac_t_layer <= {UST_LAYER_W{1'b0}};
      mac_t_col <= 2'd0;
      mac_x_req <= 1'b0;
      mac_x_row <= {UST_LAYER_W{1'b0}};
      mac_x_col <= {UST_LAYER_W{1'b0}};
      mac_seq_valid <= 1'b0;
      mac_seq_first <= 1'b0;
      mac_seq_last <= 1'b0;
      mac_seq_slot <= 2'd0;
      mac_seq_bank <= 1'b0;
      mac_seq_layer <= {UST_LAYER_W{1'b0}};
      mac_seq_base <= {UST_IDX_W{1'b0}};
      mac_seq_pass <= {PASS_W{1'b0}};
      mac_seq_claim <= 1'b0;
    end else begin
      mac_mema_req <= a_issue || b_issue;
      mac_mems_req <= a_issue;
      mac_t_req <= b_issue && op_g;
      mac_x_req <= b_issue && op_vx;
      mac_seq_valid <= a_issue || b_issue;
      mac_seq_claim <= run && mac_seq_fam_a && a_pass_start && !a_stall;
      mac_seq_slot <= seq_slot;
      mac_seq_bank <= seq_bank;
      mac_seq_pass <= seq_pass;
      if (mac_seq_fam_a) begin
        mac_seq_first <= (seq_m == {UST_DIM_W{1'b0}});
        mac_seq_last <= a_last_term;
        mac_seq_layer <= {UST_LAYER_W{1'b0}};
        mac_seq_base <= {UST_IDX_W{1'b0}};
        mac_mema_region <= op_hv ? UST_RGN_V : UST_RGN_G;
        mac_mema_buf <= op_hv ? mac_vbuf_q : 1'b0;
        mac_mema_col <= !op_hv;
        mac_mema_major <= seq_m[UST_IDX_W-1:0];
        mac_mema_minor <= {UST_IDX_W{1'b0}};
        mac_mems_region <= op_hv ? UST_RGN_H : UST_RGN_G;
        mac_mems_buf <= op_hv ? mac_hbuf_q : 1'b0;
        mac_mems_col <= 1'b1;
        mac_mems_major <= seq_m[UST_IDX_W-1:0];
        mac_mems_minor <= seq_slot_row[UST_IDX_W-1:0];
      end else begin
        mac_seq_first <= b_first_term;
        mac_seq_last <= b_last;
        mac_seq_layer <= cur_layer;
        mac_seq_base <= cur_base[UST_IDX_W-1:0];
        mac_mema_region <= (op_g || op_mf) ? UST_RGN_H : op_vx ? UST_RGN_G : UST_RGN_V;
        mac_mema_buf <= (op_g || op_mf) ? mac_hbuf_q : op_scale ? mac_vbuf_q : 1'b0;
        mac_mema_col <= op_scale;
        mac_mema_major <= b_major;
        mac_mema_minor <= cur_base[UST_IDX_W-1:0];
      end
      mac_t_layer <= cur_layer;
      mac_t_col   <= seq_term[1:0];
      mac_x_row   <= seq_term[UST_LAYER_W-1:0];
      mac_x_col   <= cur_layer;
    end
  end

  // a copy of mac_seq_fam_a for each lane
  // The copies carry keep because synthesis joins equal registers, and the one left then
  // selects the operands of every lane.
  genvar copy;
  generate
    for (copy = 0; copy < UST_LANES; copy = copy + 1) begin : g_fam_a
      (* keep *) reg seq_fam_a_copy;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) seq_fam_a_copy <= 1'b0;
        else if (seq_state == ST_SETUP) seq_fam_a_copy <= op_hv || op_gram;
      end

      assign mac_seq_lane_fam_a[copy] = seq_fam_a_copy;
    end
  endgenerate

endmodule
