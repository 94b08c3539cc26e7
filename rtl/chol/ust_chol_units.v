module ust_chol_units (
    clk,
    rst_n,
    chol_unit_grant,
    chol_unit_pick,
    chol_unit_hot,
    chol_op_vec,
    chol_op_mult,
    chol_op_cross,
    chol_op_conj,
    chol_op_keep,
    chol_op_par,
    chol_scale_next,
    chol_sum_old,
    chol_ld_packed,
    chol_unit_sum
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = UST_L_MAX + 1;
  localparam A_W = LANES * UST_CWIDE_W;
  localparam ENGINES = 3;
  localparam ENG_W = 2;
  localparam UNITS = (UST_L_MAX > 8) ? 2 : 1;
  localparam OP_DEPTH = UST_CMUL_LAT;
  localparam GROUP_LANES = 4;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  input clk;
  input rst_n;
  // the small build has one unit and leaves the second entry unused
  /* verilator lint_off UNUSEDSIGNAL */
  input [1:0] chol_unit_grant;
  input [2*ENG_W-1:0] chol_unit_pick;
  input [2*ENGINES-1:0] chol_unit_hot;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ENGINES*A_W-1:0] chol_op_vec;
  input [ENGINES*UST_CWIDE_W-1:0] chol_op_mult;
  input [ENGINES*UST_CWIDE_W-1:0] chol_op_cross;
  input [ENGINES-1:0] chol_op_conj;
  input [ENGINES*LANES-1:0] chol_op_keep;
  input [ENGINES-1:0] chol_op_par;
  input [ENGINES*2*UST_XWIDE_W-1:0] chol_scale_next;
  input [ENGINES*A_W-1:0] chol_sum_old;
  input [A_W-1:0] chol_ld_packed;
  output [UNITS*A_W-1:0] chol_unit_sum;

  genvar unit;
  integer stage;

  // per-probe fields by a two-bit probe number; the spare code gives zero
  function [A_W-1:0] pick_row;
    input [ENGINES*A_W-1:0] rows;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_row = rows[0*A_W+:A_W];
        2'd1: pick_row = rows[1*A_W+:A_W];
        2'd2: pick_row = rows[2*A_W+:A_W];
        default: pick_row = {A_W{1'b0}};
      endcase
    end
  endfunction

  function [LANES-1:0] pick_keep;
    input [ENGINES*LANES-1:0] keeps;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_keep = keeps[0*LANES+:LANES];
        2'd1: pick_keep = keeps[1*LANES+:LANES];
        2'd2: pick_keep = keeps[2*LANES+:LANES];
        default: pick_keep = {LANES{1'b0}};
      endcase
    end
  endfunction

  function [UST_CWIDE_W-1:0] pick_mult;
    input [ENGINES*UST_CWIDE_W-1:0] mults;
    input [ENGINES-1:0] hot;
    integer n;
    begin
      pick_mult = {UST_CWIDE_W{1'b0}};
      for (n = 0; n < ENGINES; n = n + 1) begin
        pick_mult = pick_mult | ({UST_CWIDE_W{hot[n]}} & mults[n*UST_CWIDE_W+:UST_CWIDE_W]);
      end
    end
  endfunction

  function [UST_WIDE_W-1:0] pick_half;
    input [ENGINES*A_W-1:0] rows;
    input integer lane;
    input integer half;
    input [ENGINES-1:0] hot;
    integer n;
    begin
      pick_half = {UST_WIDE_W{1'b0}};
      for (n = 0; n < ENGINES; n = n + 1) begin
        pick_half = pick_half | ({UST_WIDE_W{hot[n]}} &
            rows[n*A_W+lane*UST_CWIDE_W+half*UST_WIDE_W+:UST_WIDE_W]);
      end
    end
  endfunction

  function [UST_WIDE_W-1:0] pick_mult_half;
    input [ENGINES*UST_CWIDE_W-1:0] mults;
    input integer half;
    input [ENGINES-1:0] hot;
    integer n;
    begin
      pick_mult_half = {UST_WIDE_W{1'b0}};
      for (n = 0; n < ENGINES; n = n + 1) begin
        pick_mult_half = pick_mult_half | ({UST_WIDE_W{hot[n]}} &
            mults[n*UST_CWIDE_W+half*UST_WIDE_W+:UST_WIDE_W]);
      end
    end
  endfunction

  // scale of a probe and parity, by a one-hot pick of the six
  function [UST_XWIDE_W-1:0] pick_scale_hot;
    input [ENGINES*2*UST_XWIDE_W-1:0] scales;
    input [2*ENGINES-1:0] hot;
    integer n;
    begin
      pick_scale_hot = {UST_XWIDE_W{1'b0}};
      for (n = 0; n < 2 * ENGINES; n = n + 1) begin
        pick_scale_hot = pick_scale_hot |
            ({UST_XWIDE_W{hot[n]}} & scales[n*UST_XWIDE_W+:UST_XWIDE_W]);
      end
    end
  endfunction

  function pick_bit;
    input [ENGINES-1:0] bits;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_bit = bits[0];
        2'd1: pick_bit = bits[1];
        2'd2: pick_bit = bits[2];
        default: pick_bit = 1'b0;
      endcase
    end
  endfunction

  // Row operation units. A grant is registered, and the op enters its unit in
  // the next cycle from its probe's latched fields, so no arbitration sits in
  // front of the multipliers.
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      reg unit_grant_r;
      reg [ENG_W-1:0] unit_pick;
      // the last valid bit is only read a stage ahead, by unit 0's load flags
      /* verilator lint_off UNUSEDSIGNAL */
      reg [OP_DEPTH:1] unit_cm_v;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [ENG_W-1:0] unit_cm_eng[1:OP_DEPTH];
      reg [LANES-1:0] unit_cm_keep[1:OP_DEPTH];
      reg [OP_DEPTH-1:1] unit_cm_par;
      wire [A_W-1:0] unit_vec;
      integer lane;

      // Each half of a lane has its own one-hot copy of the pick, so that no
      // one register drives the whole operand select.
      (* keep *) reg [ENGINES-1:0] unit_pick_lane[0:2*LANES-1];
      (* keep *) reg [ENGINES-1:0] unit_pick_mult[0:LANES-1];

      always @(posedge clk) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          unit_pick_lane[2*lane]   <= chol_unit_hot[unit*ENGINES+:ENGINES];
          unit_pick_lane[2*lane+1] <= chol_unit_hot[unit*ENGINES+:ENGINES];
          unit_pick_mult[lane]     <= chol_unit_hot[unit*ENGINES+:ENGINES];
        end
      end

      genvar vlane;
      for (vlane = 0; vlane < LANES; vlane = vlane + 1) begin : g_vec
        assign unit_vec[vlane*UST_CWIDE_W+:UST_WIDE_W] = pick_half(
            chol_op_vec, vlane, 0, unit_pick_lane[2*vlane]
        );
        assign unit_vec[vlane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W] = pick_half(
            chol_op_vec, vlane, 1, unit_pick_lane[2*vlane+1]
        );
      end

      // The multiplier goes to every lane's products, so it is picked once a
      // lane by a copy of the pick of its own rather than once for the unit.
      wire [LANES*UST_CWIDE_W-1:0] unit_mult;
      wire [LANES-1:0] unit_conj;

      for (vlane = 0; vlane < LANES; vlane = vlane + 1) begin : g_mult
        assign unit_mult[vlane*UST_CWIDE_W+:UST_CWIDE_W] = pick_mult(
            chol_op_mult, unit_pick_mult[vlane]
        );
        assign unit_conj[vlane] = |(chol_op_conj & unit_pick_mult[vlane]);
      end

      // The cross products take a second copy of the multiplier, picked by the
      // vector's picks of the lane, so that each copy feeds two multipliers.
      wire [LANES*UST_CWIDE_W-1:0] unit_cross;

      for (vlane = 0; vlane < LANES; vlane = vlane + 1) begin : g_cross
        assign unit_cross[vlane*UST_CWIDE_W+:UST_WIDE_W] = pick_mult_half(
            chol_op_cross, 0, unit_pick_lane[2*vlane]
        );
        assign unit_cross[vlane*UST_CWIDE_W+UST_WIDE_W+:UST_WIDE_W] = pick_mult_half(
            chol_op_cross, 1, unit_pick_lane[2*vlane+1]
        );
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          unit_grant_r <= 1'b0;
          unit_pick <= {ENG_W{1'b0}};
          unit_cm_v <= {OP_DEPTH{1'b0}};
        end else begin
          unit_grant_r <= chol_unit_grant[unit];
          unit_pick <= chol_unit_pick[unit*ENG_W+:ENG_W];
          unit_cm_v <= {unit_cm_v[OP_DEPTH-1:1], unit_grant_r};
        end
      end

      always @(posedge clk) begin
        unit_cm_eng[1] <= unit_pick;
        unit_cm_keep[1] <= pick_keep(chol_op_keep, unit_pick);
        unit_cm_par <= {unit_cm_par[OP_DEPTH-2:1], pick_bit(chol_op_par, unit_pick)};
        for (stage = 2; stage <= OP_DEPTH; stage = stage + 1) begin
          unit_cm_eng[stage]  <= unit_cm_eng[stage-1];
          unit_cm_keep[stage] <= unit_cm_keep[stage-1];
        end
      end

      wire [ENG_W-1:0] unit_eng = unit_cm_eng[OP_DEPTH];
      wire [A_W-1:0] unit_old = pick_row(chol_sum_old, unit_eng);

      // The scale goes to every lane's multipliers, so it is picked a cycle ahead, from the
      // scales as they will stand, by a one-hot select over probe and parity kept once for
      // each group of GROUP_LANES lanes, and registered once for each half of a lane. A lane
      // left alone, and every lane under a load, registers a zero scale.
      (* keep *) reg [2*ENGINES-1:0] unit_scale_sel[0:GROUPS-1];
      (* keep *) reg [UST_XWIDE_W-1:0] unit_scale_lane[0:2*LANES-1];
      wire [GROUPS*UST_XWIDE_W-1:0] unit_scale_picked;
      wire [2*LANES*UST_XWIDE_W-1:0] unit_scale;
      wire unit_scale_valid;
      integer scale_pick;
      integer group;
      genvar scale_group;

      if (unit == 0) begin : g_scale_valid
        assign unit_scale_valid = unit_cm_v[OP_DEPTH-1];
      end else begin : g_scale_any
        assign unit_scale_valid = 1'b1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (group = 0; group < GROUPS; group = group + 1) begin
            unit_scale_sel[group] <= {(2 * ENGINES) {1'b0}};
          end
        end else begin
          for (group = 0; group < GROUPS; group = group + 1) begin
            for (scale_pick = 0; scale_pick < 2 * ENGINES; scale_pick = scale_pick + 1) begin
              unit_scale_sel[group][scale_pick] <=
                  (unit_cm_eng[OP_DEPTH-2] == scale_pick[ENG_W:1]) &&
                  (unit_cm_par[OP_DEPTH-2] == scale_pick[0]);
            end
          end
        end
      end

      for (scale_group = 0; scale_group < GROUPS; scale_group = scale_group + 1) begin : g_pick
        assign unit_scale_picked[scale_group*UST_XWIDE_W+:UST_XWIDE_W] = pick_scale_hot(
            chol_scale_next, unit_scale_sel[scale_group]
        );
      end

      always @(posedge clk) begin
        for (lane = 0; lane < 2 * LANES; lane = lane + 1) begin
          unit_scale_lane[lane] <= {UST_XWIDE_W{
            unit_scale_valid && unit_cm_keep[OP_DEPTH-1][lane/2]
          }} & unit_scale_picked[(lane/(2*GROUP_LANES))*UST_XWIDE_W+:UST_XWIDE_W];
        end
      end

      for (vlane = 0; vlane < 2 * LANES; vlane = vlane + 1) begin : g_scale
        assign unit_scale[vlane*UST_XWIDE_W+:UST_XWIDE_W] = unit_scale_lane[vlane];
      end

      // A load row enters unit 0's fused stage in any cycle without an op. The
      // load flag is kept once a lane, a stage ahead, because it steers every lane.
      wire [LANES-1:0] unit_load;

      if (unit == 0) begin : g_load
        (* keep *) reg [LANES-1:0] unit_load_lane;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            unit_load_lane <= {LANES{1'b1}};
          end else begin
            unit_load_lane <= {LANES{!unit_cm_v[OP_DEPTH-1]}};
          end
        end

        assign unit_load = unit_load_lane;
      end else begin : g_plain
        assign unit_load = {LANES{1'b0}};
      end

      ust_chol_rowop u_rowop (
          .clk           (clk),
          .rowop_vec     (unit_vec),
          .rowop_mult    (unit_mult),
          .rowop_cross   (unit_cross),
          .rowop_conj    (unit_conj),
          .rowop_scale   (unit_scale),
          .rowop_load    (unit_load),
          .rowop_old     (unit_old),
          .rowop_load_row(chol_ld_packed),
          .rowop_sum     (chol_unit_sum[unit*A_W+:A_W])
      );
    end
  endgenerate

endmodule
