// carrier loop localparams, included after pzl_defs.vh

// per-carrier state
localparam PZL_CPR_PHASE_W  = 32;
localparam PZL_CPR_FREQ_W   = 32;
localparam PZL_CPR_METRIC_W = 18;
localparam PZL_CPR_COUNT_W  = 16;

// active row, packed gain and acquisition fields
localparam PZL_CPR_GAIN_W     = 2 * (PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W);
localparam PZL_CPR_INTERVAL_W = 4;
localparam PZL_CPR_CACQ_W     = PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W + 2 * PZL_CPR_INTERVAL_W;

// derotator
localparam PZL_CPR_INDEX_MSB   = PZL_CPR_PHASE_W - 3;
localparam PZL_CPR_TRIG_W      = 16;
localparam PZL_CPR_PROD_W      = PZL_DATA_W + PZL_CPR_TRIG_W;
localparam PZL_CPR_ROUND_SHIFT = 15;
localparam PZL_CPR_HALF_W      = PZL_CPR_PROD_W - PZL_CPR_ROUND_SHIFT + 2;

// decisions: sector constants k of 256 m >= k M, point magnitudes in Q2.14
localparam PZL_CPR_ABS_W         = PZL_DATA_W + 1;
localparam PZL_CPR_SECTOR_SHIFT  = 8;
localparam PZL_CPR_SECTOR_W      = PZL_CPR_ABS_W + PZL_CPR_SECTOR_SHIFT;
localparam PZL_CPR_SECTOR_34     = 34;
localparam PZL_CPR_SECTOR_69     = 69;
localparam PZL_CPR_SECTOR_51     = 51;
localparam PZL_CPR_SECTOR_106    = 106;
localparam PZL_CPR_SECTOR_148    = 148;
localparam PZL_CPR_SECTOR_171    = 171;
localparam PZL_CPR_SECTOR_196    = 196;
localparam PZL_CPR_POINT_SHIFT   = 14;
localparam PZL_CPR_POINT_ONE     = 16384;
localparam PZL_CPR_POINT_COS45   = 11585;
localparam PZL_CPR_POINT_COS15   = 15826;
localparam PZL_CPR_POINT_SIN15   = 4240;
localparam PZL_CPR_POINT_COS30   = 14189;
localparam PZL_CPR_POINT_SIN30   = 8192;
localparam PZL_CPR_POWER_W       = 2 * PZL_DATA_W;
localparam PZL_CPR_RING_SUM_W    = 17;
localparam PZL_CPR_RING_SQUARE_W = 2 * PZL_CPR_RING_SUM_W;
localparam PZL_CPR_RING_SHIFT    = 4;
localparam [PZL_CPR_POWER_W-1:0] PZL_CPR_WEAK_THRESHOLD = 32'd1048576;

// stripped symbol, phase and frequency detectors, loop filter
localparam PZL_CPR_POINT_PROD_W = PZL_CPR_ABS_W + PZL_CPR_POINT_SHIFT + 1;
localparam PZL_CPR_STRIP_W      = 32;
localparam PZL_CPR_ERR_W        = PZL_CPR_STRIP_W - PZL_CPR_POINT_SHIFT;
localparam PZL_CPR_GAIN_OFFSET  = 8;
localparam PZL_CPR_TERM_W       = PZL_CPR_ERR_W + PZL_GAIN_MANT_W;
localparam PZL_CPR_WIDE_W       = PZL_CPR_TERM_W + PZL_CPR_GAIN_OFFSET;
localparam PZL_CPR_FD_PROD_W    = 2 * PZL_CPR_ERR_W;
localparam PZL_CPR_FD_SHIFT     = 16;
localparam PZL_CPR_FD_DIFF_W    = PZL_CPR_FD_PROD_W - PZL_CPR_FD_SHIFT + 1;
localparam PZL_CPR_FD_W         = 18;
localparam PZL_CPR_FLL_OFFSET   = 12;
localparam PZL_CPR_FLL_TERM_W   = PZL_CPR_FD_W + PZL_GAIN_MANT_W;
localparam PZL_CPR_FLL_WIDE_W   = PZL_CPR_FLL_TERM_W + PZL_CPR_FLL_OFFSET;
localparam PZL_CPR_INNER_SHIFT  = 3;
localparam PZL_CPR_TRACK_SHIFT  = 2;

// frequency detector fold of the stored differential product
localparam PZL_CPR_FOLD_ABS_W    = PZL_CPR_FD_W + 1;
localparam PZL_CPR_FOLD_PROD_W   = PZL_CPR_FOLD_ABS_W + PZL_CPR_POINT_SHIFT + 1;
localparam PZL_CPR_FOLD_SECTOR_W = PZL_CPR_FOLD_ABS_W + PZL_CPR_SECTOR_SHIFT;
localparam PZL_CPR_FOLD_DIFF_W   = PZL_CPR_FOLD_PROD_W + 1;

// frequency limit while the detector drives it, 2^27 is 1/32 turn per symbol
localparam PZL_CPR_FREQ_LIMIT_SHIFT = 27;

// acquisition gain boost, subtracted from the shifts and halved once locked
localparam PZL_CPR_ACQ_KP_BOOST = 2;
localparam PZL_CPR_ACQ_KI_BOOST = 4;

// lock detector: metric one is 2^16
localparam PZL_CPR_METRIC_ONE  = 65536;
localparam PZL_CPR_LOCK_SHIFT  = 8;
localparam PZL_LOCK_FIELD_W    = 8;
localparam PZL_LOCK_AVG_W      = 4;
localparam PZL_LOCK_CFG_W      = PZL_LOCK_AVG_LSB + PZL_LOCK_AVG_W;

// context word, one per carrier
localparam PZL_CPR_CTX_PHASE_LSB  = 0;
localparam PZL_CPR_CTX_FREQ_LSB   = PZL_CPR_CTX_PHASE_LSB + PZL_CPR_PHASE_W;
localparam PZL_CPR_CTX_METRIC_LSB = PZL_CPR_CTX_FREQ_LSB + PZL_CPR_FREQ_W;
localparam PZL_CPR_CTX_LOCK_BIT   = PZL_CPR_CTX_METRIC_LSB + PZL_CPR_METRIC_W;
localparam PZL_CPR_CTX_ACQ_BIT    = PZL_CPR_CTX_LOCK_BIT + 1;
localparam PZL_CPR_CTX_COUNT_LSB  = PZL_CPR_CTX_ACQ_BIT + 1;
localparam PZL_CPR_CTX_PREV_I_LSB = PZL_CPR_CTX_COUNT_LSB + PZL_CPR_COUNT_W;
localparam PZL_CPR_CTX_PREV_Q_LSB = PZL_CPR_CTX_PREV_I_LSB + PZL_CPR_ERR_W;
localparam PZL_CPR_CTX_W_I_LSB    = PZL_CPR_CTX_PREV_Q_LSB + PZL_CPR_ERR_W;
localparam PZL_CPR_CTX_W_Q_LSB    = PZL_CPR_CTX_W_I_LSB + PZL_CPR_FD_W;
localparam PZL_CPR_CTX_W          = PZL_CPR_CTX_W_Q_LSB + PZL_CPR_FD_W;

// pipeline: s0 is the input token, context read issued one cycle ahead of it,
// written at the end of s14, token out in s13, readback rows written in s15
localparam PZL_CPR_FOLD_SELECT_STAGE = 4;
localparam PZL_CPR_FD_STAGE       = 7;
localparam PZL_CPR_FLL_STAGE      = PZL_CPR_FD_STAGE + 2;
localparam PZL_CPR_LIMIT_STAGE    = PZL_CPR_FLL_STAGE + 1;
localparam PZL_CPR_DECIDE_STAGE   = 9;
localparam PZL_CPR_LOCK_STAGE     = 11;
localparam PZL_CPR_ACQ_STAGE      = 11;
localparam PZL_CPR_GAIN_STAGE     = 12;
localparam PZL_CPR_WRITE_STAGE    = 14;
localparam PZL_CPR_OUT_STAGE      = 13;
localparam PZL_CPR_READBACK_STAGE = 15;
localparam PZL_CPR_LAT            = PZL_CPR_OUT_STAGE;
