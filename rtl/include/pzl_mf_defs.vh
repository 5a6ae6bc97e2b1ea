// matched filter localparams, included inside module bodies after pzl_defs.vh

localparam PZL_MF_HIST_W    = PZL_MF_HIST * PZL_IQ_W;
localparam PZL_MF_WINDOW_W  = PZL_NUM_TAPS * PZL_IQ_W;
localparam PZL_MF_SET_BITS  = PZL_NUM_COEF * PZL_COEF_W;
localparam PZL_MF_TABLE_W   = PZL_NUM_SETS * PZL_MF_SET_BITS;
localparam PZL_MF_INDEX_W   = 5;
localparam PZL_MF_CENTRE    = PZL_NUM_COEF - 1;

// folded datapath widths, each product drops its lowest bit before the tree
localparam PZL_MF_PREADD_W  = PZL_IQ_W + 1;
localparam PZL_MF_PRODUCT_W = PZL_MF_PREADD_W + PZL_COEF_W;
localparam PZL_MF_TERM_W    = PZL_MF_PRODUCT_W - 1;
localparam PZL_MF_SUM1_W    = PZL_MF_TERM_W + 1;
localparam PZL_MF_SUM2_W    = PZL_MF_TERM_W + 2;
localparam PZL_MF_SUM3_W    = PZL_MF_TERM_W + 3;
localparam PZL_MF_ACC_W     = 32;

// tree sizes, 21 terms reduce to 11, 6, 3, 2 and 1
localparam PZL_MF_SUM1_N    = 11;
localparam PZL_MF_SUM2_N    = 6;
localparam PZL_MF_SUM3_N    = 3;

// output scaling from product units to Q1.15
localparam PZL_MF_OUT_SHIFT = 10;
localparam signed [PZL_MF_ACC_W-1:0] PZL_MF_ROUND = 32'sd512;
