// carrier loop localparams, included after pzl_defs.vh

// per-carrier state
localparam PZL_CPR_PHASE_W  = 32;
localparam PZL_CPR_FREQ_W   = 32;
localparam PZL_CPR_METRIC_W = 18;

// active copy, packed gain and acquisition fields
localparam PZL_CPR_GAIN_W  = 2 * (PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W);
localparam PZL_CPR_CACQ_W  = 21;

// derotator
localparam PZL_CPR_INDEX_MSB   = PZL_CPR_PHASE_W - 3;
localparam PZL_CPR_TRIG_W      = 16;
localparam PZL_CPR_PROD_W      = PZL_DATA_W + PZL_CPR_TRIG_W;
localparam PZL_CPR_ROUND_SHIFT = 15;
localparam PZL_CPR_HALF_W      = PZL_CPR_PROD_W - PZL_CPR_ROUND_SHIFT + 2;

// phase detector and loop filter
localparam PZL_CPR_ABS_W       = PZL_DATA_W + 1;
localparam PZL_CPR_ERR_W       = PZL_DATA_W + 2;
localparam PZL_CPR_GAIN_OFFSET = 8;
localparam PZL_CPR_TERM_W      = PZL_CPR_ERR_W + PZL_GAIN_MANT_W;
localparam PZL_CPR_WIDE_W      = PZL_CPR_TERM_W + PZL_CPR_GAIN_OFFSET;

// lock detector: vote window 128 min >= 53 max, metric one is 2^16
localparam PZL_CPR_WINDOW_MAX_MULT = 53;
localparam PZL_CPR_WINDOW_MIN_SHIFT = 7;
localparam PZL_CPR_WINDOW_W    = PZL_CPR_ABS_W + PZL_CPR_WINDOW_MIN_SHIFT;
localparam PZL_CPR_METRIC_ONE  = 65536;
localparam PZL_CPR_LOCK_SHIFT  = 8;
localparam PZL_LOCK_FIELD_W    = 8;
localparam PZL_LOCK_AVG_W      = 4;
localparam PZL_LOCK_CFG_W      = PZL_LOCK_AVG_LSB + PZL_LOCK_AVG_W;

// pipeline: state read in s0, written at the end of s11, token out in s12
localparam PZL_CPR_WRITE_STAGE = 11;
localparam PZL_CPR_OUT_STAGE   = 12;
localparam PZL_CPR_LAT         = PZL_CPR_OUT_STAGE + 1;
