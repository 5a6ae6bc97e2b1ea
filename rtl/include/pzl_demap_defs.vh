// demapper localparams, included after pzl_defs.vh

// active copy and the derived 16-APSK constants, unsigned Q2.14
localparam PZL_DMP_APSK_W   = 48;
localparam PZL_DMP_CONST_W  = 16;
localparam PZL_DMP_R1_LSB   = 0;
localparam PZL_DMP_R2_LSB   = 16;
localparam PZL_DMP_KA_LSB   = 32;
localparam PZL_DMP_RADII_W  = 2 * PZL_DMP_CONST_W;
localparam [PZL_DMP_CONST_W-1:0] PZL_DMP_KA_PSK = 16'd16384;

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

// averages word
localparam PZL_DMP_AVG_M2_LSB    = 0;
localparam PZL_DMP_AVG_M4_LSB    = PZL_DMP_AVG_M2_LSB + PZL_DMP_M2_W;
localparam PZL_DMP_AVG_COUNT_LSB = PZL_DMP_AVG_M4_LSB + PZL_DMP_M4_W;
localparam PZL_DMP_AVG_WORD_W    = PZL_DMP_AVG_COUNT_LSB + PZL_DMP_COUNT_W;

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
localparam PZL_DMP_KA_SHIFT   = 14;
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
localparam [PZL_DMP_ROOT_W-1:0]     PZL_DMP_AMP_DEFAULT  = 16'd16384;
localparam [PZL_DMP_PAIR_W-1:0]     PZL_DMP_PAIRS_DEFAULT = 4'd2;

// held amplitude and held gain words
localparam PZL_DMP_AMP_WORD_W   = PZL_DMP_ROOT_W + PZL_DMP_PAIR_W;
localparam PZL_DMP_SCALE_WORD_W = PZL_DMP_GAIN_W + PZL_DMP_HOLD_EXP_W;

// llr scaling: K is 4 (BPSK), 2 sqrt 2 (QPSK) or 2 (8-PSK, 16-APSK) in units of 2^-14
localparam PZL_DMP_SCALE_W    = 16;
localparam PZL_DMP_K_W        = 17;
localparam [PZL_DMP_K_W-1:0] PZL_DMP_K_BPSK = 17'd65536;
localparam [PZL_DMP_K_W-1:0] PZL_DMP_K_QPSK = 17'd46341;
localparam [PZL_DMP_K_W-1:0] PZL_DMP_K_POINT = 17'd32768;
localparam PZL_DMP_KS_W       = PZL_DMP_K_W + PZL_DMP_SCALE_W - 1;
localparam PZL_DMP_KS_SHIFT   = 14;
localparam PZL_DMP_F_W        = 2 * PZL_DMP_GAIN_W;
localparam PZL_DMP_FM_W       = 18;
localparam PZL_DMP_F_SHIFT_W  = 5;
localparam PZL_DMP_COEF_W     = 18;
localparam PZL_DMP_LLR_PROD_W = PZL_DMP_COEF_W + PZL_DMP_FM_W;
localparam PZL_DMP_LLR_PRE    = 6;
localparam PZL_DMP_LLR_WIDE_W = PZL_DMP_LLR_PROD_W + PZL_DMP_LLR_PRE;
localparam PZL_DMP_ROUND_BASE = 46;
localparam PZL_DMP_ROUND_MAX  = PZL_DMP_LLR_WIDE_W - 1;
localparam PZL_DMP_CLAMP_W    = 8;

// 8-PSK and 16-APSK metrics: cos 45, cos 15 and sin 15 degrees in units of 2^-16
localparam [15:0] PZL_DMP_COS45 = 16'd46341;
localparam [15:0] PZL_DMP_COS15 = 16'd63303;
localparam [15:0] PZL_DMP_SIN15 = 16'd16962;
localparam PZL_DMP_ABS_W      = PZL_DATA_W;
localparam PZL_DMP_PROJ_W     = 18;
localparam PZL_DMP_PROJ_SHIFT = 15;
localparam PZL_DMP_PSK8_SHIFT = 14;
localparam PZL_DMP_RING_SHIFT = 13;
localparam PZL_DMP_SQUARE_W   = 18;
localparam PZL_DMP_TERM_BASE  = 12;
localparam PZL_DMP_METRIC_W   = 25;
localparam PZL_DMP_METRIC_FRAC = 2;
localparam PZL_DMP_METRIC_STAGE = 36;

// pipeline: averages word read for d0 and written at the end of d10, held
// amplitude read for d39 and written there, held scale likewise in d43, radii
// loaded in d35, token out in d51
localparam PZL_DMP_AVG_WRITE_STAGE = 10;
localparam PZL_DMP_AMP_STAGE  = 39;
localparam PZL_DMP_HOLD_STAGE = 43;
localparam PZL_DMP_RADII_STAGE = 35;
localparam PZL_DMP_SQRT_LAT   = PZL_DMP_ROOT_W;
localparam PZL_DMP_RECIP_LAT  = PZL_DMP_ROOT_W;
localparam PZL_DMP_EST_STAGE  = 44;
localparam PZL_DMP_OUT_STAGE  = 51;
localparam PZL_DMP_LAT        = PZL_DMP_OUT_STAGE + 1;
