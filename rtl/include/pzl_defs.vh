// shared localparams, included inside module bodies

// sample and datapath widths
localparam PZL_IQ_W        = 12;
localparam PZL_TDATA_W     = 24;
localparam PZL_DATA_W      = 16;
localparam PZL_SCNT_W      = 8;
localparam PZL_STEP_W      = 32;
localparam PZL_MU_W        = 30;
localparam PZL_COEF_W      = 16;
localparam PZL_NUM_TAPS    = 41;
localparam PZL_NUM_COEF    = 21;
localparam PZL_NUM_SETS    = 8;
localparam PZL_SET_W       = 3;
localparam PZL_MF_HIST     = 40;
localparam PZL_LLR_W       = 6;
localparam PZL_NUM_LLR     = 4;
localparam PZL_SEQ_W       = 16;
localparam PZL_CNT_W       = 16;
localparam PZL_FIFO_DEPTH  = 16;
localparam PZL_FIFO_AW     = 4;
localparam PZL_MIN_CARRIERS = 8;

// modulation field
localparam [1:0] PZL_MOD_BPSK   = 2'd0;
localparam [1:0] PZL_MOD_QPSK   = 2'd1;
localparam [1:0] PZL_MOD_8PSK   = 2'd2;
localparam [1:0] PZL_MOD_16APSK = 2'd3;

// detector mode field (value 3 behaves as mu = 1)
localparam [1:0] PZL_MU_PLUS1  = 2'd0;
localparam [1:0] PZL_MU_ZERO   = 2'd1;
localparam [1:0] PZL_MU_MINUS1 = 2'd2;

// fixed latencies, in cycles, from the cycle a sample is accepted
localparam PZL_ING_LAT     = 4;
localparam PZL_MF_LAT      = 12;
localparam PZL_MARK_LEAD   = PZL_ING_LAT + PZL_MF_LAT;
localparam PZL_DIRECT_LAT  = 3;
localparam PZL_DRAIN_CYCLES = 192;
localparam PZL_CORR_QUEUE  = 4;

// output beat layout
localparam PZL_BEAT_W          = 64;
localparam PZL_BEAT_LLR0_LSB   = 0;
localparam PZL_BEAT_LLR1_LSB   = 6;
localparam PZL_BEAT_LLR2_LSB   = 12;
localparam PZL_BEAT_LLR3_LSB   = 18;
localparam PZL_BEAT_HARD_LSB   = 24;
localparam PZL_BEAT_HARD_W     = 4;
localparam PZL_BEAT_MOD_LSB    = 28;
localparam PZL_BEAT_TLOCK_BIT  = 30;
localparam PZL_BEAT_CLOCK_BIT  = 31;
localparam PZL_BEAT_SEQ_LSB    = 32;
localparam PZL_BEAT_DROP_BIT   = 48;
localparam PZL_BEAT_CARRIER_LSB = 56;
localparam PZL_BEAT_CARRIER_W  = 5;

// fifo entry layout: beat bits [48:0]
localparam PZL_FIFO_W      = 49;

// apb
localparam PZL_PADDR_W     = 16;

// global registers
localparam [15:0] PZL_REG_ID          = 16'h0000;
localparam [15:0] PZL_REG_BUILD       = 16'h0004;
localparam [15:0] PZL_REG_CTRL        = 16'h0008;
localparam [15:0] PZL_REG_COMMIT      = 16'h000C;
localparam [15:0] PZL_REG_IRQ_STATUS  = 16'h0010;
localparam [15:0] PZL_REG_IRQ_ENABLE  = 16'h0014;
localparam [15:0] PZL_REG_SLOT_ERRORS = 16'h0018;
localparam [15:0] PZL_REG_STATUS      = 16'h001C;
localparam [15:0] PZL_REG_AGC         = 16'h0020;
localparam [15:0] PZL_REG_LLR_SCALE   = 16'h0024;
localparam [15:0] PZL_REG_TLOCK       = 16'h0028;
localparam [15:0] PZL_REG_CLOCK       = 16'h002C;
localparam [15:0] PZL_REG_RHO_MIN     = 16'h0030;
localparam [15:0] PZL_REG_EST         = 16'h0034;

// per-carrier register block
localparam [15:0] PZL_CARRIER_BASE    = 16'h0100;
localparam        PZL_CARRIER_STRIDE  = 64;
localparam [5:0]  PZL_CREG_CFG        = 6'h00;
localparam [5:0]  PZL_CREG_STEP       = 6'h04;
localparam [5:0]  PZL_CREG_TLOOP      = 6'h08;
localparam [5:0]  PZL_CREG_TPULL      = 6'h0C;
localparam [5:0]  PZL_CREG_CLOOP      = 6'h10;
localparam [5:0]  PZL_CREG_CACQ       = 6'h14;
localparam [5:0]  PZL_CREG_RING       = 6'h18;
localparam [5:0]  PZL_CREG_STATUS     = 6'h20;
localparam [5:0]  PZL_CREG_ESN0       = 6'h24;
localparam [5:0]  PZL_CREG_FREQ       = 6'h28;
localparam [5:0]  PZL_CREG_GAPS       = 6'h2C;
localparam [5:0]  PZL_CREG_DROPS      = 6'h30;
localparam [5:0]  PZL_CREG_AGC_GAIN   = 6'h34;

// coefficient memory
localparam [15:0] PZL_COEF_BASE       = 16'h1000;
localparam        PZL_COEF_SET_STRIDE = 128;

// identification
localparam [31:0] PZL_ID_VALUE        = 32'h505A_4C44;

// CFG fields
localparam PZL_CFG_ENABLE_BIT = 0;
localparam PZL_CFG_MOD_LSB    = 1;
localparam PZL_CFG_MU_LSB     = 3;
localparam PZL_CFG_SET_LSB    = 5;
localparam [31:0] PZL_CFG_MASK = 32'h0000_00FF;

// loop gain fields (TLOOP, CLOOP): gain = mantissa * 2^-(shift + offset)
localparam PZL_GAIN_KP_MANT_LSB  = 0;
localparam PZL_GAIN_KP_SHIFT_LSB = 8;
localparam PZL_GAIN_KI_MANT_LSB  = 16;
localparam PZL_GAIN_KI_SHIFT_LSB = 24;
localparam PZL_GAIN_MANT_W       = 8;
localparam PZL_GAIN_SHIFT_W      = 5;
localparam [31:0] PZL_GAIN_MASK  = 32'h1FFF_1FFF;
localparam [31:0] PZL_TLOOP_MASK = 32'h9FFF_1FFF;

// CACQ fields
localparam PZL_CACQ_FLL_MANT_LSB  = 0;
localparam PZL_CACQ_FLL_SHIFT_LSB = 8;
localparam PZL_CACQ_DWELL_LSB     = 16;
localparam PZL_CACQ_LOSS_LSB      = 20;
localparam [31:0] PZL_CACQ_MASK   = 32'h00FF_1FFF;

// TPULL, RING fields
localparam PZL_TPULL_W            = 24;
localparam [31:0] PZL_TPULL_MASK  = 32'h00FF_FFFF;
localparam PZL_RING_W             = 11;
localparam [31:0] PZL_RING_MASK   = 32'h0000_07FF;

// CTRL, STATUS, IRQ bits
localparam PZL_CTRL_RESYNC_BIT    = 0;
localparam PZL_STATUS_ALIGNED_BIT = 0;
localparam PZL_STATUS_RESYNC_BIT  = 1;
localparam PZL_IRQ_SLOT_ERROR_BIT = 0;
localparam PZL_IRQ_DROP_BIT       = 1;
localparam PZL_IRQ_GAP_BIT        = 2;
localparam PZL_IRQ_TLOCK_LOSS_BIT = 3;
localparam PZL_IRQ_CLOCK_LOSS_BIT = 4;
localparam PZL_IRQ_W              = 5;

// AGC register fields
localparam PZL_AGC_REF_LSB   = 0;
localparam PZL_AGC_REF_W     = 13;
localparam PZL_AGC_RATE_LSB  = 16;
localparam PZL_AGC_RATE_W    = 4;
localparam PZL_AGC_FREEZE_BIT = 20;
localparam [31:0] PZL_AGC_MASK = 32'h001F_1FFF;

// lock register fields (TLOCK, CLOCK)
localparam PZL_LOCK_ON_LSB    = 0;
localparam PZL_LOCK_OFF_LSB   = 8;
localparam PZL_LOCK_AVG_LSB   = 16;
localparam [31:0] PZL_LOCK_MASK = 32'h000F_FFFF;

// estimator register fields
localparam PZL_EST_SHIFT_LSB  = 0;
localparam PZL_EST_FLOOR_LSB  = 4;
localparam PZL_EST_M2MIN_LSB  = 8;
localparam PZL_EST_M2MIN_W    = 16;
localparam [31:0] PZL_EST_MASK = 32'h00FF_FFFF;

// per-carrier reset values
localparam [31:0] PZL_CFG_RESET   = 32'h0000_0022;
localparam [31:0] PZL_STEP_RESET  = 32'h8000_0000;
localparam [31:0] PZL_TPULL_RESET = 32'h0041_8937;
localparam [31:0] PZL_RING_RESET  = 32'h0000_02DA;
