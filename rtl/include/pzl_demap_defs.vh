// demapper localparams, included after pzl_defs.vh

// active copy
localparam PZL_DMP_APSK_W = 48;

// estimator state
localparam PZL_DMP_P2_W     = 17;
localparam PZL_DMP_P4_W     = 2 * PZL_DMP_P2_W;
localparam PZL_DMP_AVG_FRAC = 8;
localparam PZL_DMP_M4_FRAC  = 4;
localparam PZL_DMP_M2_W     = PZL_DMP_P2_W + PZL_DMP_AVG_FRAC;
localparam PZL_DMP_M4_W     = PZL_DMP_P4_W + PZL_DMP_M4_FRAC;
localparam PZL_DMP_COUNT_W  = 15;
localparam PZL_DMP_ENERGY_W = 2 * PZL_DATA_W;
localparam PZL_DMP_P2_SHIFT = 14;
localparam PZL_DMP_VALID_COUNT = 64;

// EST fields
localparam PZL_EST_SHIFT_W = 4;
localparam PZL_EST_FLOOR_W = 4;

// scale in floating form
localparam PZL_DMP_NORM_W     = 26;
localparam PZL_DMP_PAIR_W     = 4;
localparam PZL_DMP_MAX_PAIRS  = 13;
localparam PZL_DMP_MANT_W     = 15;
localparam PZL_DMP_MANT_LSB   = 11;
localparam PZL_DMP_X_SHIFT    = 10;
localparam PZL_DMP_ROOT_W     = 16;
localparam PZL_DMP_RADICAND_W = 2 * PZL_DMP_ROOT_W;
localparam PZL_DMP_AMP_SHIFT  = 15;
localparam PZL_DMP_EXP_W      = 4;
localparam PZL_DMP_GAIN_W     = 18;
localparam PZL_DMP_GAIN_SHIFT = 14;
localparam PZL_DMP_HOLD_EXP_W = 5;
localparam PZL_DMP_ESN0_W     = 16;
localparam PZL_DMP_ESN0_SHIFT = 23;

// held scale after first: A_NOM at 10 dB
localparam [PZL_DMP_GAIN_W-1:0]     PZL_DMP_GAIN_DEFAULT = 18'd163840;
localparam [PZL_DMP_HOLD_EXP_W-1:0] PZL_DMP_EXP_DEFAULT  = 5'd6;
localparam [PZL_DMP_ESN0_W-1:0]     PZL_DMP_ESN0_DEFAULT = 16'd2560;

// llr scaling: K is 4 (BPSK) or 2 sqrt 2 (QPSK) in units of 2^-14
localparam PZL_DMP_SCALE_W    = 16;
localparam PZL_DMP_K_W        = 17;
localparam [PZL_DMP_K_W-1:0] PZL_DMP_K_BPSK = 17'd65536;
localparam [PZL_DMP_K_W-1:0] PZL_DMP_K_QPSK = 17'd46341;
localparam PZL_DMP_KS_W       = PZL_DMP_K_W + PZL_DMP_SCALE_W - 1;
localparam PZL_DMP_KS_SHIFT   = 14;
localparam PZL_DMP_F_W        = 2 * PZL_DMP_GAIN_W;
localparam PZL_DMP_FM_W       = 18;
localparam PZL_DMP_F_SHIFT_W  = 5;
localparam PZL_DMP_LLR_PROD_W = PZL_DATA_W + PZL_DMP_FM_W;
localparam PZL_DMP_LLR_PRE    = 6;
localparam PZL_DMP_LLR_WIDE_W = PZL_DMP_LLR_PROD_W + PZL_DMP_LLR_PRE;
localparam PZL_DMP_ROUND_BASE = 46;
localparam PZL_DMP_ROUND_MAX  = 40;
localparam PZL_DMP_CLAMP_W    = 8;

// pipeline: averages read in d0 and written at the end of d10, held scale in
// d43, token out in d51
localparam PZL_DMP_SQRT_LAT   = PZL_DMP_ROOT_W;
localparam PZL_DMP_RECIP_LAT  = PZL_DMP_ROOT_W;
localparam PZL_DMP_EST_STAGE  = 44;
localparam PZL_DMP_OUT_STAGE  = 51;
localparam PZL_DMP_LAT        = PZL_DMP_OUT_STAGE + 1;
