// timing error detector localparams, included inside module bodies

// pipeline depth
localparam PZL_TED_NORM_STAGES = 20;
localparam PZL_TED_SYM_LAT     = 12;
localparam PZL_TED_CORR_LAT    = 30;

// correction target, L_T = ceil(PZL_TED_CORR_SPAN / N)
localparam PZL_TED_CORR_SPAN   = 48;

// normalizers, A_NOM = 2^PZL_TED_NOM_LOG2
localparam PZL_TED_NOM_LOG2     = 13;
localparam PZL_TED_NORM_LAT     = PZL_TED_NORM_STAGES - 1;
localparam PZL_TED_RHO_W        = 16;

// mu = 0 cordic, start value round(A_NOM * 2^ROT_FRAC / K) for 16 iterations
localparam PZL_TED_CORDIC_ITER  = 16;
localparam PZL_TED_CORDIC_VFRAC = 6;
localparam PZL_TED_CORDIC_ROT_W = 25;
localparam PZL_TED_CORDIC_RFRAC = 10;
localparam PZL_TED_CORDIC_START = 5094007;

// mu = -1 reciprocal
localparam PZL_TED_RHO_SHIFT    = 12;
localparam PZL_TED_POW_W        = 32;
localparam PZL_TED_ZCOUNT_W     = 5;
localparam PZL_TED_SEED_INDEX_W = 8;
localparam PZL_TED_SEED_W       = 17;
localparam PZL_TED_MANT_W       = 18;
localparam PZL_TED_RECIP_FRAC   = 17;
localparam PZL_TED_RECIP_SCALE  = 22;

// detector, u = (p_i + p_q) / 2^shift with the shift per mode
localparam PZL_TED_DIFF_W       = PZL_DATA_W + 1;
localparam PZL_TED_PROD_W       = 32;
localparam PZL_TED_U_W          = 18;
localparam PZL_TED_U_SHIFT_MU1  = 13;
localparam PZL_TED_U_SHIFT_MU0  = 15;
localparam PZL_TED_U_SHIFT_MUM1 = 16;
localparam PZL_TED_U_SPLIT      = PZL_TED_U_SHIFT_MUM1;
localparam PZL_TED_U_FRAC_W     = PZL_TED_U_SPLIT - PZL_TED_U_SHIFT_MU1;
localparam PZL_TED_U_HIGH_W     = PZL_TED_PROD_W - PZL_TED_U_SPLIT;
localparam PZL_TED_U_CARRY_W    = 2;
localparam PZL_TED_U_LOW_W      = PZL_TED_U_SPLIT + PZL_TED_U_CARRY_W;
localparam PZL_TED_U_SUM_W      = PZL_TED_U_HIGH_W + 2;
localparam PZL_TED_U_WIDE_W     = PZL_TED_U_SUM_W + PZL_TED_U_FRAC_W;

// loop filter, gains scaled by G = round(STEP / 2^23)
localparam PZL_TED_GAINS_W       = 2 * (PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W);
localparam PZL_TED_RATIO_W       = 10;
localparam PZL_TED_RATIO_SHIFT   = 23;
localparam PZL_TED_SCALED_GAIN_W = 17;
localparam PZL_TED_GAIN_PROD_W   = PZL_TED_U_W + PZL_TED_SCALED_GAIN_W + 1;
localparam PZL_TED_KP_LEFT       = 1;
localparam PZL_TED_KI_LEFT       = 7;
localparam PZL_TED_CORR_W      = 32;
localparam PZL_TED_INC_W       = 31;
localparam PZL_TED_INTEG_W     = 30;
localparam PZL_TED_INTEG_FRAC  = 5;
localparam PZL_TED_LIMIT_W     = PZL_TPULL_W + PZL_TED_INTEG_FRAC;
localparam PZL_TED_SUM_W       = 32;

// lock detector
localparam PZL_TED_POWER_W     = 32;
localparam PZL_TED_POWER_SHIFT = 16;
localparam PZL_TED_VP_W        = PZL_TED_POWER_W - PZL_TED_POWER_SHIFT;
localparam PZL_TED_SP_W        = 31;
localparam PZL_TED_SA_W        = 31;
localparam PZL_TED_AGE_W       = 16;
localparam PZL_TED_THR_W       = 8;
localparam PZL_TED_AVG_W       = 4;
localparam PZL_TED_THR_FRAC    = 8;
localparam PZL_TED_THR_PROD_W  = PZL_TED_SP_W + PZL_TED_THR_W;
localparam PZL_TED_THR_LIMIT_W = PZL_TED_THR_PROD_W - PZL_TED_THR_FRAC;

// half-symbol hop, windows of 2^PZL_TED_HPOS_W symbols
localparam PZL_TED_HREF_W      = PZL_TED_VP_W;
localparam PZL_TED_HPOS_W      = 8;
localparam PZL_TED_HSUM_W      = PZL_TED_VP_W + PZL_TED_HPOS_W;
localparam PZL_TED_HDIF_W      = PZL_TED_VP_W + PZL_TED_HPOS_W + 1;
localparam PZL_TED_HOP_W       = 3;
localparam PZL_TED_HOP_EN_BIT  = 31;
localparam PZL_TED_HOP_MARGIN  = 4;
localparam PZL_TED_HOP_FLOOR   = 8;
localparam PZL_TED_HOP_SHIFT   = 19;
localparam PZL_TED_HOP_DELAY   = 14;
localparam PZL_TED_HOP_WORD_W  = PZL_TED_HREF_W + PZL_TED_HSUM_W + PZL_TED_HDIF_W + PZL_TED_HPOS_W + PZL_TED_HOP_W;

localparam PZL_TED_LOCK_WORD_W = PZL_TED_SP_W + PZL_TED_SA_W + PZL_TED_AGE_W + PZL_TED_HOP_WORD_W;
