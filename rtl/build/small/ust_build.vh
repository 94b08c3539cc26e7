// small build
localparam UST_M_MAX = 32;
localparam UST_L_MAX = 8;
localparam UST_K_MAX = 8;
localparam UST_N_MAX = 32;
localparam UST_LANES = 8;
localparam UST_AXI_DW = 128;
localparam UST_BUILD_ID = 8'h53;
