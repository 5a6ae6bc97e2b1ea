// interpolator localparams, included after NUM_CARRIERS is declared

// nco
localparam [PZL_STEP_W-1:0] PZL_ITP_ONE     = 32'h4000_0000;
localparam [PZL_STEP_W-1:0] PZL_ITP_W_MAX   = 32'hFFFF_FFFF;
localparam [PZL_STEP_W-1:0] PZL_ITP_T_FIRST = 32'h8000_0000;
localparam PZL_ITP_INT_W   = PZL_STEP_W - PZL_MU_W;
localparam PZL_ITP_HALF_W  = PZL_STEP_W / 2;
localparam PZL_ITP_SUM_W   = PZL_STEP_W + 2;

// correction queue
localparam PZL_ITP_QUEUE_AW = $clog2(PZL_CORR_QUEUE);
localparam PZL_ITP_COUNT_W  = PZL_ITP_QUEUE_AW + 1;

// farrow filter
localparam PZL_ITP_FMU_W      = 17;
localparam PZL_ITP_MU_DROP    = PZL_MU_W - PZL_ITP_FMU_W - 1;
localparam PZL_ITP_COEF_W     = 19;
localparam PZL_ITP_DIFF_W     = PZL_DATA_W + 1;
localparam PZL_ITP_HORNER_SHIFT = 17;
localparam PZL_ITP_OUT_SHIFT  = 18;
localparam PZL_ITP_PRODUCT_W  = 2 * PZL_ITP_COEF_W;

// passband cubic, 2^18 times the coefficients of c3 and c2
localparam PZL_ITP_TAP_W = 20;
localparam signed [PZL_ITP_TAP_W-1:0] PZL_ITP_C3_DA = 20'sd56440;
localparam signed [PZL_ITP_TAP_W-1:0] PZL_ITP_C3_BC = 20'sd163814;
localparam signed [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_A  = 20'sd175610;
localparam signed [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_B  = -20'sd331953;
localparam signed [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_C  = 20'sd159515;
localparam signed [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_D  = 20'sd6291;

// the same taps in canonical signed digits, tap = plus - minus
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C3_DA_PLUS  = 20'h10080;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C3_DA_MINUS = 20'h02408;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C3_BC_PLUS  = 20'h28008;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C3_BC_MINUS = 20'h00022;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_A_PLUS   = 20'h40002;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_A_MINUS  = 20'h15208;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_B_PLUS   = 20'h00050;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_B_MINUS  = 20'h51101;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_C_PLUS   = 20'h28020;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_C_MINUS  = 20'h01105;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_D_PLUS   = 20'h02094;
localparam [PZL_ITP_TAP_W-1:0] PZL_ITP_C2_D_MINUS  = 20'h00801;
localparam PZL_ITP_HIST       = 3;

// timing
localparam PZL_ITP_LAT  = 10;
localparam PZL_ITP_K_A  = PZL_MARK_LEAD / NUM_CARRIERS + 1;
localparam PZL_ITP_L_T  = (48 + NUM_CARRIERS - 1) / NUM_CARRIERS;

// context word, one per carrier
localparam PZL_ITP_HIST_W         = PZL_ITP_HIST * PZL_DATA_W;
localparam PZL_ITP_CTX_TIME_LSB   = 0;
localparam PZL_ITP_CTX_CORR_LSB   = PZL_ITP_CTX_TIME_LSB + PZL_STEP_W;
localparam PZL_ITP_CTX_HIST_I_LSB = PZL_ITP_CTX_CORR_LSB + PZL_STEP_W;
localparam PZL_ITP_CTX_HIST_Q_LSB = PZL_ITP_CTX_HIST_I_LSB + PZL_ITP_HIST_W;
localparam PZL_ITP_CTX_ONTIME_BIT = PZL_ITP_CTX_HIST_Q_LSB + PZL_ITP_HIST_W;
localparam PZL_ITP_CTX_FIRST_BIT  = PZL_ITP_CTX_ONTIME_BIT + 1;
localparam PZL_ITP_CTX_W          = PZL_ITP_CTX_FIRST_BIT + 1;

// correction queue entry, target above value
localparam PZL_ITP_ENTRY_W = PZL_SCNT_W + PZL_STEP_W;
