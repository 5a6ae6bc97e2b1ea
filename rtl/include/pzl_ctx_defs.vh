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
