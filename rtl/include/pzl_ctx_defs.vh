// pzl_ctx localparams, included inside module bodies after pzl_defs.vh

// address regions
localparam [15:0] PZL_CTX_GLOBAL_END   = 16'h0038;
localparam [15:0] PZL_CTX_COEF_END     = 16'h1400;
localparam        PZL_CTX_CARRIER_AW   = 6;
localparam        PZL_CTX_CARRIER_IDX_W = 6;
localparam [5:0]  PZL_CTX_CARRIER_FIRST = PZL_CARRIER_BASE[11:6];
localparam        PZL_CTX_COEF_INDEX_W = 5;
localparam        PZL_CTX_COEF_LAST    = PZL_NUM_COEF - 1;
localparam [3:0]  PZL_CTX_FULL_STRB    = 4'b1111;

// field masks of registers without an entry in pzl_defs.vh
localparam [31:0] PZL_CTX_LLR_SCALE_MASK = 32'h0000_FFFF;
localparam [31:0] PZL_CTX_RHO_MIN_MASK   = 32'h0000_FFFF;
localparam [31:0] PZL_CTX_ESN0_MASK      = 32'h0000_FFFF;
localparam        PZL_CTX_ESN0_W         = 16;
localparam        PZL_CTX_AGC_GAIN_W     = 16;
localparam        PZL_CTX_FREQ_W         = 32;
localparam        PZL_CTX_APSK_W         = 48;
localparam        PZL_CTX_BUILD_W        = 8;

// CSTATUS bits
localparam PZL_CSTATUS_TLOCK_BIT     = 0;
localparam PZL_CSTATUS_CLOCK_BIT     = 1;
localparam PZL_CSTATUS_ENABLED_BIT   = 2;
localparam PZL_CSTATUS_ACQUIRING_BIT = 3;

// apply report set
localparam PZL_CTX_REPORT_W      = 7;
localparam PZL_CTX_REPORT_ING    = 0;
localparam PZL_CTX_REPORT_MF     = 1;
localparam PZL_CTX_REPORT_ITP    = 2;
localparam PZL_CTX_REPORT_TED    = 3;
localparam PZL_CTX_REPORT_CPR    = 4;
localparam PZL_CTX_REPORT_DMP    = 5;
localparam PZL_CTX_REPORT_FIFO   = 6;

// drain timer and alignment hold
localparam PZL_CTX_DRAIN_W       = 8;
localparam PZL_CTX_ING_REPORT_LAT = 2;
localparam PZL_CTX_HOLD_W        = 2;

// fifo and output queue
localparam PZL_CTX_COUNT_W       = PZL_FIFO_AW + 1;
localparam PZL_CTX_TOKEN_W       = 32;
localparam PZL_CTX_QUEUE_DEPTH   = 3;
localparam PZL_CTX_ENTRY_W       = PZL_BEAT_CARRIER_W + PZL_FIFO_W;

// ring-ratio unit steps, counted from the first access cycle of a RING write
localparam PZL_CTX_RING_STALL      = 24;
localparam PZL_CTX_RING_STEP_W     = 5;
localparam PZL_CTX_RING_SQUARE     = 0;
localparam PZL_CTX_RING_ENERGY     = 1;
localparam PZL_CTX_RING_NORMALIZE  = 2;
localparam PZL_CTX_RING_PRODUCT    = 3;
localparam PZL_CTX_RING_TERMS      = 4;
localparam PZL_CTX_RING_DENOMINATOR = 5;
localparam PZL_CTX_RING_CHECK      = 6;
localparam PZL_CTX_RING_INV_FIRST  = 7;
localparam PZL_CTX_RING_INV_LAST   = 15;
localparam PZL_CTX_RING_INV_ROUND  = 16;
localparam PZL_CTX_RING_SQRT_FIRST = 2;
localparam PZL_CTX_RING_SQRT_LAST  = 12;
localparam PZL_CTX_RING_DIV_FIRST  = 13;
localparam PZL_CTX_RING_DIV_LAST   = 21;
localparam PZL_CTX_RING_RADII_ROUND = 22;

// ring-ratio datapath widths
localparam PZL_CTX_RING_SQUARE_W   = 2 * PZL_RING_W;
localparam PZL_CTX_RING_ENERGY_W   = PZL_CTX_RING_SQUARE_W + 2;
localparam PZL_CTX_RING_ROOT_W     = 22;
localparam PZL_CTX_RING_ROOT3_W    = PZL_CTX_RING_ROOT_W + 2;
localparam PZL_CTX_RING_SQRT_REM_W = PZL_CTX_RING_ROOT_W + 1;
localparam PZL_CTX_RING_QUOT_W     = 18;
localparam PZL_CTX_RING_NORM_W     = 18;
localparam PZL_CTX_RING_SHIFT_W    = 3;
localparam PZL_CTX_RING_PRODUCT_W  = 2 * PZL_CTX_RING_NORM_W;
localparam PZL_CTX_RING_PRODUCT_DROP = 8;
localparam PZL_CTX_RING_LINEAR_SHIFT = 10;
localparam PZL_CTX_RING_OFFSET_EXP = 27;
localparam PZL_CTX_RING_TERM_W     = PZL_CTX_RING_PRODUCT_W - PZL_CTX_RING_PRODUCT_DROP;
localparam PZL_CTX_RING_SUM_W      = PZL_CTX_RING_TERM_W + 1;
localparam PZL_CTX_RING_DEN_W      = PZL_CTX_RING_TERM_W + 2;
localparam PZL_CTX_RING_NUM_W      = PZL_CTX_RING_TERM_W + 2;
localparam PZL_CTX_RING_NUM_DROP   = 4;
localparam PZL_CTX_RING_CONST_W    = 16;
localparam PZL_CTX_RING_R1_LSB     = 0;
localparam PZL_CTX_RING_R2_LSB     = 16;
localparam PZL_CTX_RING_INV_LSB    = 32;

// 16-APSK constants of the RING reset value 0x2DA (R1, R2, 1 / (2 - k_a)),
// computed with the integer algorithm of pzl_ctx_ring and checked by the unit test
localparam [PZL_CTX_APSK_W-1:0] PZL_CTX_APSK_RESET = 48'h53D6_486E_1967;
