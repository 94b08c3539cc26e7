// sweep core pass modes
localparam [1:0] UST_JMODE_FIRST = 2'd0;
localparam [1:0] UST_JMODE_SWEEP = 2'd1;
localparam [1:0] UST_JMODE_NORM = 2'd2;
localparam [1:0] UST_JMODE_SCALE = 2'd3;

// held columns of the sweep, indexed by the next step's pair modulo four
localparam UST_JHELD_SLOTS = 4;

// lane latency: a product of ust_jev_mul, the complex product's add, then the final add
localparam UST_JMUL_LAT = UST_MUL_LAT + 1;
localparam UST_JCMUL_LAT = UST_JMUL_LAT + UST_ADD_LAT;
localparam UST_JLANE_LAT = UST_JCMUL_LAT + UST_ADD_LAT;

// fused Gram sums: product exponent, product mantissa and the signed fixed-point sum
localparam UST_JDOT_EXP_W = 9;
localparam UST_JDOT_MANT_W = 48;
localparam UST_JDOT_SUM_W = 58;
