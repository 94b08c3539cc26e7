// large build
localparam UST_M_MAX = 64;
localparam UST_L_MAX = 16;
localparam UST_K_MAX = 16;
localparam UST_N_MAX = 64;
localparam UST_LANES = 32;
localparam UST_AXI_DW = 256;
localparam UST_BUILD_ID = 8'h4c;
