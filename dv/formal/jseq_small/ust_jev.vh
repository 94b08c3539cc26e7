// engine sizes of the sweep core's formal build: 8 columns of two slices of 4 elements, with the
// field widths of the shipped build
localparam UST_JEV_M_MAX = 8;
localparam UST_JEV_COLS = 8;
localparam UST_JEV_SLICE = 4;
localparam UST_JEV_SLICES = 2;
localparam UST_JEV_PAIRS = 4;
localparam UST_JEV_SWEEPS_MAX = 15;

localparam UST_JEV_DIM_W = 7;
localparam UST_JEV_COL_W = 6;
localparam UST_JEV_PAIR_W = 5;
localparam UST_JEV_MADDR_W = 7;
localparam UST_JEV_SWEEP_W = 4;
localparam UST_JEV_ROT_W = 11;
localparam UST_JEV_ORDER_W = UST_JEV_COLS * UST_JEV_COL_W;
localparam UST_JEV_LIST_W = UST_JEV_COLS * UST_WIDE_W;

localparam UST_JEV_VEC_CREDITS = 4;
