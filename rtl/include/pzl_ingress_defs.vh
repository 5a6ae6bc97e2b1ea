// ingress localparams, included inside module bodies after pzl_defs.vh

// agc gain code, g = (4096 + F) * 2^(E - 20)
localparam PZL_ING_GAIN_W      = 16;
localparam PZL_ING_GAIN_EXP_W  = 4;
localparam PZL_ING_GAIN_FRAC_W = 12;
localparam PZL_ING_MANT_W      = PZL_ING_GAIN_FRAC_W + 1;
localparam [PZL_ING_GAIN_W-1:0] PZL_ING_GAIN_ONE = 16'h8000;
localparam [PZL_ING_GAIN_W-1:0] PZL_ING_GAIN_MAX = 16'hFFFF;
localparam PZL_ING_SHIFT_BASE  = 20;

// agc datapath widths
localparam PZL_ING_PRODUCT_W   = 26;
localparam PZL_ING_MAG_W       = PZL_IQ_W;
localparam PZL_ING_ERROR_W     = 14;
localparam PZL_ING_UPDATE_W    = PZL_ING_GAIN_W + 2;
