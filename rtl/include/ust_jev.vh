// engine sizes
localparam UST_JEV_M_MAX = 64;
localparam UST_JEV_COLS = 64;
localparam UST_JEV_SLICE = 32;
localparam UST_JEV_SLICES = 2;
localparam UST_JEV_LANES = 16;
localparam UST_JEV_PAIRS = 32;
localparam UST_JEV_AXI_DW = 256;
localparam UST_JEV_SWEEPS_MAX = 15;
localparam UST_JEV_QUEUE_DEPTH = 16;
localparam UST_JEV_COMP_DEPTH = 16;

// identification and build constants
localparam [31:0] UST_JEV_ID_VALUE = 32'h5553_4a45;
localparam [7:0] UST_JEV_BUILD_ID = 8'h4a;

// field widths
localparam UST_JEV_DIM_W = 7;
localparam UST_JEV_COL_W = 6;
localparam UST_JEV_PAIR_W = 5;
localparam UST_JEV_MADDR_W = 7;
localparam UST_JEV_SWEEP_W = 4;
localparam UST_JEV_ROT_W = 11;
localparam UST_JEV_SLICE_W = UST_JEV_SLICE * UST_CWIDE_W;
localparam UST_JEV_ORDER_W = UST_JEV_COLS * UST_JEV_COL_W;
localparam UST_JEV_LIST_W = UST_JEV_COLS * UST_WIDE_W;
localparam UST_JEV_VEXP_W = UST_JEV_COLS * UST_BF_EXP_W;
localparam UST_JEV_DESC_W = 512;
localparam UST_JEV_REC_W = 512;

// column store read latency, address to data
localparam UST_JEV_MEM_RD_LAT = 2;

// eigenvector slices the store may have in flight towards the DMA
localparam UST_JEV_VEC_CREDITS = 4;

// status word bits above the code and reason
localparam UST_JST_CONVERGED = 16;
localparam UST_JST_NOT_CONVERGED = 17;
localparam UST_JST_NOT_PSD = 18;
localparam UST_JST_RANK_DEFICIENT = 19;

// reject reasons
localparam [7:0] UST_JRJ_M = 8'd1;
localparam [7:0] UST_JRJ_BMAX = 8'd2;
localparam [7:0] UST_JRJ_SWEEPS = 8'd3;
localparam [7:0] UST_JRJ_FRAC = 8'd4;
localparam [7:0] UST_JRJ_TAU = 8'd5;
localparam [7:0] UST_JRJ_R_ADDR = 8'd6;
localparam [7:0] UST_JRJ_VEC_ADDR = 8'd7;
localparam [7:0] UST_JRJ_VAL_ADDR = 8'd8;
localparam [7:0] UST_JRJ_REC_ADDR = 8'd9;

// descriptor, 32-bit word offsets and fields
localparam UST_JDESC_WORDS = 16;
localparam UST_JDESC_SIZE = 0;
localparam UST_JDESC_TAG = 1;
localparam UST_JDESC_FRAC = 2;
localparam UST_JDESC_TAU = 3;
localparam UST_JDESC_R_ADDR = 4;
localparam UST_JDESC_VEC_ADDR = 5;
localparam UST_JDESC_VAL_ADDR = 6;
localparam UST_JDESC_REC_ADDR = 7;
localparam UST_JDESC_M_LSB = 0;
localparam UST_JDESC_BMAX_LSB = 8;
localparam UST_JDESC_SWEEPS_LSB = 16;

// record, 32-bit word offsets
localparam UST_JREC_WORDS = 16;
localparam UST_JREC_STATUS = 0;
localparam UST_JREC_TAG = 1;
localparam UST_JREC_EMAX = 2;
localparam UST_JREC_SWEEPS = 3;
localparam UST_JREC_ROTATIONS = 4;
localparam UST_JREC_RATIO = 5;
localparam UST_JREC_BOUT = 6;
localparam UST_JREC_FRACTION = 7;

// ust_jdma commands
localparam [2:0] UST_JCMD_DESC = 3'd0;
localparam [2:0] UST_JCMD_LOAD = 3'd1;
localparam [2:0] UST_JCMD_VEC = 3'd2;
localparam [2:0] UST_JCMD_VAL = 3'd3;
localparam [2:0] UST_JCMD_REC = 3'd4;

// default threshold 2^-16 and sweep limit of the accuracy campaign
localparam [31:0] UST_JEV_TAU_DEFAULT = 32'h3780_0000;
localparam UST_JEV_SWEEPS_DEFAULT = 8;
