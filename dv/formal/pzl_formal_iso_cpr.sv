module pzl_formal_iso_cpr (
    input wire [  2:0] carrier_a_in,
    input wire [  2:0] carrier_b_in,
    input wire         a_valid,
    input wire         a_first,
    input wire         a_apply,
    input wire [ 32:0] a_data,
    input wire [ 31:0] a_cfg,
    input wire [ 31:0] a_cloop,
    input wire [ 31:0] a_cacq,
    input wire [ 47:0] a_apsk,
    input wire         a_direct,
    input wire [  1:0] b_valid,
    input wire [  1:0] b_first,
    input wire [  1:0] b_apply,
    input wire [ 65:0] b_data,
    input wire [511:0] other_cfg,
    input wire [511:0] other_cloop,
    input wire [511:0] other_cacq,
    input wire [767:0] other_apsk,
    input wire [ 15:0] other_direct,
    input wire [ 31:0] clock_cfg
);

  `include "pzl_defs.vh"
  `include "pzl_cpr_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam COPIES = 2;
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam LAST = PZL_CPR_READBACK_STAGE;
  localparam OUT = PZL_CPR_OUT_STAGE;
  localparam WRITE = PZL_CPR_WRITE_STAGE;
  localparam TOKEN_SLOT_LSB = 3;
  localparam [5:0] SINCE_MAX = 6'd63;
  localparam MOD_W = 2;
  localparam ACTIVE_W = MOD_W + PZL_CPR_GAIN_W + PZL_CPR_CACQ_W + PZL_CPR_RING_SUM_W;
  localparam Z_W = 2 * PZL_DATA_W;
  localparam ENTRY_W = MOD_W + PZL_CPR_RING_SUM_W + PZL_LOCK_CFG_W + PZL_CPR_METRIC_W + 1
                       + 2 * PZL_CPR_ERR_W;
  localparam DETECT_EARLY = PZL_CPR_LOCK_STAGE;
  localparam DETECT_LATE = PZL_CPR_WRITE_STAGE;
  localparam DEROTATE = 6;
  localparam STAGE_DATA_W = 1024;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // carriers chosen once
  reg              started = 1'b0;
  reg [SLOT_W-1:0] carrier_a_q;
  reg [SLOT_W-1:0] carrier_b_q;
  wire [SLOT_W-1:0] carrier_a = started ? carrier_a_q : carrier_a_in;
  wire [SLOT_W-1:0] carrier_b = started ? carrier_b_q : carrier_b_in;

  always @(posedge clk) begin
    started     <= 1'b1;
    carrier_a_q <= carrier_a;
    carrier_b_q <= carrier_b;
  end

  always @* assume (carrier_a != carrier_b);

  // carrier a, the same in both copies
  reg                  a_pre_valid = 1'b0;
  reg                  a_direct_q = 1'b0;
  reg [          31:0] a_cfg_q;
  reg [          31:0] a_cloop_q;
  reg [          31:0] a_cacq_q;
  reg [          47:0] a_apsk_q;
  reg [          31:0] a_cfg_last;
  reg [          31:0] a_cloop_last;
  reg [          31:0] a_cacq_last;
  reg [          47:0] a_apsk_last;
  reg [          31:0] clock_q;

  always @(posedge clk) begin
    a_pre_valid  <= a_valid && rst_n;
    a_direct_q   <= a_direct && rst_n;
    a_cfg_q      <= a_cfg;
    a_cloop_q    <= a_cloop;
    a_cacq_q     <= a_cacq;
    a_apsk_q     <= a_apsk;
    a_cfg_last   <= a_cfg_q;
    a_cloop_last <= a_cloop_q;
    a_cacq_last  <= a_cacq_q;
    a_apsk_last  <= a_apsk_q;
    clock_q      <= clock_cfg;
  end

  // pzl_ctx keeps the shadows locked until every owed row is loaded, which
  // pzl_formal_iso_load proves for the load lag
  wire a_owed = g_copy[0].owed || g_copy[1].owed;

  always @* begin
    if (a_owed)
      assume (a_cfg_q == a_cfg_last && a_cloop_q == a_cloop_last && a_cacq_q == a_cacq_last
              && a_apsk_q == a_apsk_last);
  end

  // active row of carrier a as loaded from its shadows
  wire [PZL_CPR_RING_SUM_W-1:0] a_ring_sum = a_apsk_q[PZL_DMP_R1_LSB+:PZL_DMP_CONST_W]
                                             + a_apsk_q[PZL_DMP_R2_LSB+:PZL_DMP_CONST_W];
  wire [ACTIVE_W-1:0] a_active = {
    a_ring_sum,
    a_cacq_q[PZL_CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W],
    a_cacq_q[PZL_CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W],
    a_cacq_q[PZL_CACQ_FLL_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    a_cacq_q[PZL_CACQ_FLL_MANT_LSB+:PZL_GAIN_MANT_W],
    a_cloop_q[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    a_cloop_q[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    a_cloop_q[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    a_cloop_q[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W],
    a_cfg_q[PZL_CFG_MOD_LSB+:MOD_W]
  };

  // symbols of one carrier are at least 2N cycles apart, and the first
  // symbol of carrier a after reset starts its loop
  reg [5:0] a_since = SINCE_MAX;
  reg       a_seen = 1'b0;
  reg       a_context_written = 1'b0;

  wire a_token = g_copy[0].valid && g_copy[0].slot == carrier_a;

  always @(posedge clk) begin
    if (a_token) a_since <= 6'd1;
    else if (a_since != SINCE_MAX) a_since <= a_since + 1'b1;
    if (a_token) a_seen <= 1'b1;
    if (g_copy[0].is_a[WRITE]) a_context_written <= 1'b1;
  end

  always @* begin
    if (checking && a_pre_valid) assume (a_since >= 6'(SPACING - 1) && !a_token);
    if (checking && a_token && !a_seen) assume (g_copy[0].first);
  end

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    reg                       b_pre_valid = 1'b0;
    reg                       valid = 1'b0;
    reg [         SLOT_W-1:0] slot;
    reg                       first;
    reg                       apply;
    reg [               32:0] data;
    reg [32*NUM_CARRIERS-1:0] shadow_cfg;
    reg [32*NUM_CARRIERS-1:0] shadow_cloop;
    reg [32*NUM_CARRIERS-1:0] shadow_cacq;
    reg [48*NUM_CARRIERS-1:0] shadow_apsk;
    reg [   NUM_CARRIERS-1:0] direct_apply;

    wire              pre_valid = a_pre_valid || b_pre_valid;
    wire [SLOT_W-1:0] pre_slot = a_pre_valid ? carrier_a : carrier_b;

    wire [NUM_CARRIERS-1:0] mask_1 = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1} << carrier_a;

    // tokens of a or b, registered so that they change at clock edges only
    always @(posedge clk) begin
      b_pre_valid  <= b_valid[k] && rst_n;
      valid        <= pre_valid;
      slot         <= pre_slot;
      first        <= a_pre_valid ? a_first : b_first[k];
      apply        <= a_pre_valid ? a_apply : b_apply[k];
      data         <= a_pre_valid ? a_data : b_data[33*k+:33];
      direct_apply <= rst_n ? (other_direct[8*k+:8] & ~mask_1) | (a_direct ? mask_1 : 8'd0) : 8'd0;
    end

    // the carrier's own slice comes from a, every other slice is free per copy
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_slice
      always @(posedge clk) begin
        shadow_cfg[32*c+:32]   <= c == carrier_a ? a_cfg : other_cfg[256*k+32*c+:32];
        shadow_cloop[32*c+:32] <= c == carrier_a ? a_cloop : other_cloop[256*k+32*c+:32];
        shadow_cacq[32*c+:32]  <= c == carrier_a ? a_cacq : other_cacq[256*k+32*c+:32];
        shadow_apsk[48*c+:48]  <= c == carrier_a ? a_apsk : other_apsk[384*k+48*c+:48];
      end
    end

    // one token a cycle
    always @* assume (!(a_pre_valid && b_pre_valid));

    // spacing of carrier b
    reg [5:0] b_since = SINCE_MAX;
    wire      b_token = valid && slot == carrier_b;

    always @(posedge clk) begin
      if (b_token) b_since <= 6'd1;
      else if (b_since != SINCE_MAX) b_since <= b_since + 1'b1;
    end

    always @* begin
      if (checking && b_pre_valid) assume (b_since >= 6'(SPACING - 1) && !b_token);
    end

    wire                       cpr_pre_valid;
    wire [         SLOT_W-1:0] cpr_pre_slot;
    wire                       cpr_valid;
    wire [         SLOT_W-1:0] cpr_slot;
    wire                       cpr_first;
    wire                       cpr_apply;
    wire [               15:0] cpr_i;
    wire [               15:0] cpr_q;
    wire                       cpr_tlock;
    wire                       cpr_clock;
    wire                       cpr_applied_valid;
    wire [         SLOT_W-1:0] cpr_applied_slot;
    wire [   NUM_CARRIERS-1:0] cpr_lock;
    wire [   NUM_CARRIERS-1:0] cpr_acquiring;
    wire [32*NUM_CARRIERS-1:0] cpr_freq;

    pzl_cpr #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_cpr (
        .clk              (clk),
        .rst_n            (rst_n),
        .ted_pre_valid    (pre_valid),
        .ted_pre_slot     (pre_slot),
        .ted_valid        (valid),
        .ted_slot         (slot),
        .ted_first        (first),
        .ted_apply        (apply),
        .ted_i            (data[15:0]),
        .ted_q            (data[31:16]),
        .ted_tlock        (data[32]),
        .ctx_shadow_cfg   (shadow_cfg),
        .ctx_shadow_cloop (shadow_cloop),
        .ctx_shadow_cacq  (shadow_cacq),
        .ctx_shadow_apsk  (shadow_apsk),
        .ctx_direct_apply (direct_apply),
        .ctx_clock        (clock_q),
        .cpr_pre_valid    (cpr_pre_valid),
        .cpr_pre_slot     (cpr_pre_slot),
        .cpr_valid        (cpr_valid),
        .cpr_slot         (cpr_slot),
        .cpr_first        (cpr_first),
        .cpr_apply        (cpr_apply),
        .cpr_i            (cpr_i),
        .cpr_q            (cpr_q),
        .cpr_tlock        (cpr_tlock),
        .cpr_clock        (cpr_clock),
        .cpr_applied_valid(cpr_applied_valid),
        .cpr_applied_slot (cpr_applied_slot),
        .cpr_lock         (cpr_lock),
        .cpr_acquiring    (cpr_acquiring),
        .cpr_freq         (cpr_freq)
    );

    // token stages s0 to s15
    wire [LAST:0] stage_valid;
    wire [SLOT_W-1:0] stage_slot[LAST+1];
    wire [2:0] stage_flags[OUT+1];
    wire [LAST:0] is_a;

    assign stage_valid[0] = valid;
    assign stage_slot[0]  = slot;
    assign stage_flags[0] = {first, apply, data[32]};
    assign stage_valid[1] = u_cpr.valid_s1;
    assign stage_slot[1]  = u_cpr.token_s1[TOKEN_SLOT_LSB+:SLOT_W];
    assign stage_flags[1] = u_cpr.token_s1[2:0];

    for (genvar stage = 2; stage <= LAST; stage++) begin : g_stage
      assign stage_valid[stage] = u_cpr.valid_pipe[stage];
      if (stage <= OUT) begin : g_token
        assign stage_slot[stage]  = u_cpr.g_token[stage].token_q[TOKEN_SLOT_LSB+:SLOT_W];
        assign stage_flags[stage] = u_cpr.g_token[stage].token_q[2:0];
      end else begin : g_slot
        assign stage_slot[stage] = u_cpr.g_slot[stage].slot_q;
      end
    end

    for (genvar stage = 0; stage <= LAST; stage++) begin : g_is_a
      assign is_a[stage] = stage_valid[stage] && stage_slot[stage] == carrier_a;
    end

    // arrays and load state of carrier a
    wire [PZL_CPR_CTX_W-1:0] context_row =
        u_cpr.u_loop.u_context.g_flops.row_data[carrier_a*PZL_CPR_CTX_W+:PZL_CPR_CTX_W];
    wire [ACTIVE_W-1:0] active_row = u_cpr.u_active.g_flops.row_data[carrier_a*ACTIVE_W+:ACTIVE_W];
    wire active_written = u_cpr.active_written[carrier_a];
    wire owed = u_cpr.owed[carrier_a];
    wire [ACTIVE_W-1:0] active_s0 = u_cpr.active_s0;
    wire [PZL_CPR_CTX_W-1:0] context_s0 = u_cpr.u_loop.context_s0;

    // inputs of the cut blocks
    wire [PZL_CPR_PHASE_W+Z_W-1:0] derotate_in = {u_cpr.phase_s1, u_cpr.x_i_s1, u_cpr.x_q_s1};
    wire [Z_W-1:0] z_s6 = {u_cpr.z_i_s6, u_cpr.z_q_s6};
    wire [ENTRY_W-1:0] detect_in = {
      u_cpr.mod_s1,
      u_cpr.ring_sum_s1,
      u_cpr.clock_cfg_s1,
      u_cpr.metric_s1,
      u_cpr.lock_s1,
      u_cpr.prev_i_s1,
      u_cpr.prev_q_s1
    };
    wire acq_s11 = u_cpr.acq_s11;
    wire [2*PZL_CPR_FOLD_ABS_W-1:0] fold_in_s2 = {u_cpr.u_loop.fold_abs_i_s2, u_cpr.u_loop.fold_abs_q_s2};
    wire [PZL_CPR_FOLD_ABS_W-1:0] sector_in_s3 = u_cpr.u_loop.fold_high_s3;
    wire [PZL_CPR_FD_W+PZL_GAIN_MANT_W-1:0] fll_in_s7 = {u_cpr.u_loop.fd_s7, u_cpr.u_loop.fll_mant_pipe[7]};
    wire [PZL_CPR_ERR_W+PZL_CPR_GAIN_W-1:0] gain_in_s11 = {u_cpr.error_s11, u_cpr.u_loop.gain_pipe[11]};
    wire [4*PZL_CPR_FOLD_PROD_W-1:0] fold_product_s3 = {
      u_cpr.u_loop.fold_i_cos45_s3,
      u_cpr.u_loop.fold_i_cos30_s3,
      u_cpr.u_loop.fold_q_cos45_s3,
      u_cpr.u_loop.fold_q_cos30_s3
    };
    wire [2*PZL_CPR_FOLD_SECTOR_W-1:0] sector_product_s4 = {
      u_cpr.u_loop.fold_sector_69_s4, u_cpr.u_loop.fold_sector_106_s4
    };
    wire [PZL_CPR_FLL_TERM_W-1:0] fll_product_s8 = u_cpr.u_loop.fll_product_s8;
    wire [2*PZL_CPR_TERM_W-1:0] gain_product_s12 = {u_cpr.u_loop.kp_product_s12, u_cpr.u_loop.ki_product_s12};
    wire [PZL_CPR_ERR_W:0] detect_early = {u_cpr.error_s11, u_cpr.lock_s11};
    wire [1+PZL_CPR_METRIC_W+2*PZL_CPR_ERR_W+2*PZL_CPR_FD_W-1:0] detect_late = {
      u_cpr.lock_s14,
      u_cpr.metric_s14,
      u_cpr.y_i_s14,
      u_cpr.y_q_s14,
      u_cpr.w_i_s14,
      u_cpr.w_q_s14
    };

    // pipeline data of the token in each stage
    wire [STAGE_DATA_W-1:0] stage_data[1:LAST];

    assign stage_data[1] = STAGE_DATA_W'({
      u_cpr.mod_s1, u_cpr.gain_s1, u_cpr.cacq_s1, u_cpr.ring_sum_s1, u_cpr.clock_cfg_s1, u_cpr.x_i_s1,
      u_cpr.x_q_s1, u_cpr.u_loop.phase_s1, u_cpr.u_loop.freq_s1, u_cpr.u_loop.metric_s1,
      u_cpr.u_loop.lock_s1, u_cpr.u_loop.acq_s1, u_cpr.u_loop.count_s1, u_cpr.u_loop.prev_i_s1,
      u_cpr.u_loop.prev_q_s1, u_cpr.u_loop.w_i_s1, u_cpr.u_loop.w_q_s1
    });
    assign stage_data[2] = STAGE_DATA_W'({
      u_cpr.u_loop.count_limit_s2, u_cpr.u_loop.g_phase[2].value, u_cpr.u_loop.g_freq[2].value,
      u_cpr.u_loop.g_acq[2].value, u_cpr.u_loop.g_fll_on[2].value, u_cpr.u_loop.g_count_plus[2].value,
      u_cpr.u_loop.g_gain[2].value, u_cpr.u_loop.g_mod[2].value, u_cpr.u_loop.g_fll_active[2].value,
      u_cpr.u_loop.g_fll_mant[2].value, u_cpr.u_loop.g_fll_shift[2].value, u_cpr.u_loop.fold_abs_i_s2,
      u_cpr.u_loop.fold_abs_q_s2, u_cpr.u_loop.fold_negate_s2
    });
    assign stage_data[3] = STAGE_DATA_W'({
      u_cpr.u_loop.g_phase[3].value, u_cpr.u_loop.g_freq[3].value, u_cpr.u_loop.g_acq[3].value,
      u_cpr.u_loop.g_fll_on[3].value, u_cpr.u_loop.g_count_plus[3].value,
      u_cpr.u_loop.g_reached[3].value, u_cpr.u_loop.g_gain[3].value, u_cpr.u_loop.g_mod[3].value,
      u_cpr.u_loop.g_fll_active[3].value, u_cpr.u_loop.g_fll_mant[3].value,
      u_cpr.u_loop.g_fll_shift[3].value, u_cpr.u_loop.fold_high_s3, u_cpr.u_loop.fold_low_s3,
      u_cpr.u_loop.fold_i_dominant_s3, u_cpr.u_loop.fold_abs_i_s3, u_cpr.u_loop.fold_abs_q_s3,
      u_cpr.u_loop.fold_i_cos45_s3, u_cpr.u_loop.fold_i_cos30_s3, u_cpr.u_loop.fold_q_cos45_s3,
      u_cpr.u_loop.fold_q_cos30_s3, u_cpr.u_loop.fold_negate_s3
    });
    assign stage_data[4] = STAGE_DATA_W'({
      u_cpr.u_loop.g_phase[4].value, u_cpr.u_loop.g_freq[4].value, u_cpr.u_loop.g_acq[4].value,
      u_cpr.u_loop.g_fll_on[4].value, u_cpr.u_loop.g_count_plus[4].value,
      u_cpr.u_loop.g_reached[4].value, u_cpr.u_loop.g_gain[4].value, u_cpr.u_loop.g_mod[4].value,
      u_cpr.u_loop.g_fll_active[4].value, u_cpr.u_loop.g_fll_mant[4].value,
      u_cpr.u_loop.g_fll_shift[4].value, u_cpr.u_loop.fold_low_scaled_s4,
      u_cpr.u_loop.fold_sector_69_s4, u_cpr.u_loop.fold_sector_106_s4, u_cpr.u_loop.fold_i_dominant_s4,
      u_cpr.u_loop.fold_abs_i_s4, u_cpr.u_loop.fold_abs_q_s4, u_cpr.u_loop.fold_i_cos45_s4,
      u_cpr.u_loop.fold_i_cos30_s4, u_cpr.u_loop.fold_q_cos45_s4, u_cpr.u_loop.fold_q_cos30_s4,
      u_cpr.u_loop.fold_negate_s4
    });
    assign stage_data[5] = STAGE_DATA_W'({
      u_cpr.u_loop.g_phase[5].value, u_cpr.u_loop.g_freq[5].value, u_cpr.u_loop.g_acq[5].value,
      u_cpr.u_loop.g_fll_on[5].value, u_cpr.u_loop.g_count_plus[5].value,
      u_cpr.u_loop.g_reached[5].value, u_cpr.u_loop.g_gain[5].value,
      u_cpr.u_loop.g_fll_active[5].value, u_cpr.u_loop.g_fll_mant[5].value,
      u_cpr.u_loop.g_fll_shift[5].value, u_cpr.u_loop.fold_q_by_c_s5, u_cpr.u_loop.fold_i_by_s_s5,
      u_cpr.u_loop.fold_negate_s5
    });
    assign stage_data[6] = STAGE_DATA_W'({
      u_cpr.u_loop.g_phase[6].value, u_cpr.u_loop.g_freq[6].value, u_cpr.u_loop.g_acq[6].value,
      u_cpr.u_loop.g_fll_on[6].value, u_cpr.u_loop.g_count_plus[6].value,
      u_cpr.u_loop.g_reached[6].value, u_cpr.u_loop.g_gain[6].value,
      u_cpr.u_loop.g_fll_active[6].value, u_cpr.u_loop.g_fll_mant[6].value,
      u_cpr.u_loop.g_fll_shift[6].value, u_cpr.u_loop.fold_diff_s6
    });
    assign stage_data[7] = STAGE_DATA_W'({
      u_cpr.g_symbol[7].z_i_q, u_cpr.g_symbol[7].z_q_q, u_cpr.u_loop.g_phase[7].value,
      u_cpr.u_loop.g_freq[7].value, u_cpr.u_loop.g_acq[7].value, u_cpr.u_loop.g_fll_on[7].value,
      u_cpr.u_loop.g_count_plus[7].value, u_cpr.u_loop.g_reached[7].value,
      u_cpr.u_loop.g_gain[7].value, u_cpr.u_loop.g_fll_active[7].value,
      u_cpr.u_loop.g_fll_mant[7].value, u_cpr.u_loop.g_fll_shift[7].value, u_cpr.u_loop.fd_s7
    });
    assign stage_data[8] = STAGE_DATA_W'({
      u_cpr.g_symbol[8].z_i_q, u_cpr.g_symbol[8].z_q_q, u_cpr.u_loop.g_phase[8].value,
      u_cpr.u_loop.g_freq[8].value, u_cpr.u_loop.g_acq[8].value, u_cpr.u_loop.g_fll_on[8].value,
      u_cpr.u_loop.g_count_plus[8].value, u_cpr.u_loop.g_reached[8].value,
      u_cpr.u_loop.g_gain[8].value, u_cpr.u_loop.g_fll_active[8].value,
      u_cpr.u_loop.g_fll_shift[8].value, u_cpr.u_loop.fll_product_s8
    });
    assign stage_data[9] = STAGE_DATA_W'({
      u_cpr.g_symbol[9].z_i_q, u_cpr.g_symbol[9].z_q_q, u_cpr.u_loop.g_phase[9].value,
      u_cpr.u_loop.g_freq[9].value, u_cpr.u_loop.g_acq[9].value, u_cpr.u_loop.g_fll_on[9].value,
      u_cpr.u_loop.g_count_plus[9].value, u_cpr.u_loop.g_reached[9].value,
      u_cpr.u_loop.g_gain[9].value, u_cpr.u_loop.g_fll_active[9].value, u_cpr.u_loop.fll_term_s9
    });
    assign stage_data[10] = STAGE_DATA_W'({
      u_cpr.g_symbol[10].z_i_q, u_cpr.g_symbol[10].z_q_q, u_cpr.u_loop.g_phase[10].value,
      u_cpr.u_loop.g_acq[10].value, u_cpr.u_loop.g_fll_on[10].value,
      u_cpr.u_loop.g_count_plus[10].value, u_cpr.u_loop.g_reached[10].value,
      u_cpr.u_loop.g_gain[10].value, u_cpr.u_loop.freq_sum_s10, u_cpr.u_loop.freq_kept_s10,
      u_cpr.u_loop.fll_active_s10
    });
    assign stage_data[11] = STAGE_DATA_W'({
      u_cpr.g_symbol[11].z_i_q, u_cpr.g_symbol[11].z_q_q, u_cpr.u_loop.g_phase[11].value,
      u_cpr.u_loop.g_acq[11].value, u_cpr.u_loop.g_fll_on[11].value,
      u_cpr.u_loop.g_count_plus[11].value, u_cpr.u_loop.g_reached[11].value,
      u_cpr.u_loop.g_gain[11].value, u_cpr.u_loop.g_freq_early[11].value
    });
    assign stage_data[12] = STAGE_DATA_W'({
      u_cpr.g_symbol[12].z_i_q, u_cpr.g_symbol[12].z_q_q, u_cpr.u_loop.g_phase[12].value,
      u_cpr.u_loop.g_gain[12].value, u_cpr.u_loop.g_freq_early[12].value,
      u_cpr.u_loop.g_acq_next[12].value, u_cpr.u_loop.g_count_next[12].value, u_cpr.u_loop.clock_s12,
      u_cpr.u_loop.kp_product_s12, u_cpr.u_loop.ki_product_s12
    });
    assign stage_data[13] = STAGE_DATA_W'({
      u_cpr.g_symbol[13].z_i_q, u_cpr.g_symbol[13].z_q_q, u_cpr.u_loop.g_phase[13].value,
      u_cpr.u_loop.g_freq_early[13].value, u_cpr.u_loop.g_acq_next[13].value,
      u_cpr.u_loop.g_count_next[13].value, u_cpr.u_loop.clock_s13, u_cpr.u_loop.kp_term_s13,
      u_cpr.u_loop.ki_term_s13
    });
    assign stage_data[14] = STAGE_DATA_W'({
      u_cpr.u_loop.g_acq_next[14].value, u_cpr.u_loop.g_count_next[14].value,
      u_cpr.u_loop.freq_next_s14, u_cpr.u_loop.phase_partial_s14
    });
    assign stage_data[15] = STAGE_DATA_W'({
      u_cpr.u_loop.freq_s15, u_cpr.u_loop.lock_s15, u_cpr.u_loop.acq_s15
    });

`ifndef SPEC_ONLY
    // a copy that has loaded the owed row holds the locked shadow fields
    always @* begin
      if (checking && a_owed && !owed)
        pzl_formal_iso_cpr_loaded_state: assert (active_written && active_row == a_active);
    end

    // the copy's own registers of carrier a follow the shared inputs
    always @* begin
      if (checking)
        pzl_formal_iso_cpr_input_state: assert (shadow_cfg[32*carrier_a+:32] == a_cfg_q
                                                && shadow_cloop[32*carrier_a+:32] == a_cloop_q
                                                && shadow_cacq[32*carrier_a+:32] == a_cacq_q
                                                && shadow_apsk[48*carrier_a+:48] == a_apsk_q
                                                && direct_apply[carrier_a] == a_direct_q);
    end
`endif
  end

  // the cut blocks are functions of their inputs, so equal inputs give equal outputs
  reg [DETECT_LATE:1] entry_equal = '0;
  reg [DETECT_LATE-DEROTATE:0] z_equal = '0;
  reg [DETECT_LATE-DETECT_EARLY:0] acq_equal = '0;

  always @(posedge clk) begin
    entry_equal <= {entry_equal[DETECT_LATE-1:1], g_copy[0].derotate_in == g_copy[1].derotate_in
                    && g_copy[0].detect_in == g_copy[1].detect_in};
    z_equal     <= {z_equal[DETECT_LATE-DEROTATE-1:0], g_copy[0].z_s6 == g_copy[1].z_s6};
    acq_equal   <= {acq_equal[DETECT_LATE-DETECT_EARLY-1:0], g_copy[0].acq_s11 == g_copy[1].acq_s11};
  end

  // loop products, one cycle after their operands
  reg fold_in_equal = 1'b0;
  reg sector_in_equal = 1'b0;
  reg fll_in_equal = 1'b0;
  reg gain_in_equal = 1'b0;

  always @(posedge clk) begin
    fold_in_equal   <= g_copy[0].fold_in_s2 == g_copy[1].fold_in_s2;
    sector_in_equal <= g_copy[0].sector_in_s3 == g_copy[1].sector_in_s3;
    fll_in_equal    <= g_copy[0].fll_in_s7 == g_copy[1].fll_in_s7;
    gain_in_equal   <= g_copy[0].gain_in_s11 == g_copy[1].gain_in_s11;
  end

  wire [LAST:0] both_valid = g_copy[0].stage_valid & g_copy[1].stage_valid;

  always @* begin
    if (both_valid[3] && fold_in_equal) assume (g_copy[0].fold_product_s3 == g_copy[1].fold_product_s3);
    if (both_valid[4] && sector_in_equal) assume (g_copy[0].sector_product_s4 == g_copy[1].sector_product_s4);
    if (both_valid[8] && fll_in_equal) assume (g_copy[0].fll_product_s8 == g_copy[1].fll_product_s8);
    if (both_valid[12] && gain_in_equal) assume (g_copy[0].gain_product_s12 == g_copy[1].gain_product_s12);
  end

  wire acq_now_equal = g_copy[0].acq_s11 == g_copy[1].acq_s11;

  always @* begin
    if (g_copy[0].stage_valid[DEROTATE] && g_copy[1].stage_valid[DEROTATE] && entry_equal[DEROTATE-1])
      assume (g_copy[0].z_s6 == g_copy[1].z_s6);
    if (g_copy[0].stage_valid[DETECT_EARLY] && g_copy[1].stage_valid[DETECT_EARLY]
        && entry_equal[DETECT_EARLY-1] && z_equal[DETECT_EARLY-DEROTATE-1] && acq_now_equal)
      assume (g_copy[0].detect_early == g_copy[1].detect_early);
    if (g_copy[0].stage_valid[DETECT_LATE] && g_copy[1].stage_valid[DETECT_LATE]
        && entry_equal[DETECT_LATE-1] && z_equal[DETECT_LATE-DEROTATE-1]
        && acq_equal[DETECT_LATE-DETECT_EARLY-1])
      assume (g_copy[0].detect_late == g_copy[1].detect_late);
  end

  // outputs of carrier a
  wire a_pre_0 = g_copy[0].cpr_pre_valid && g_copy[0].cpr_pre_slot == carrier_a;
  wire a_pre_1 = g_copy[1].cpr_pre_valid && g_copy[1].cpr_pre_slot == carrier_a;
  wire a_out_0 = g_copy[0].cpr_valid && g_copy[0].cpr_slot == carrier_a;
  wire a_out_1 = g_copy[1].cpr_valid && g_copy[1].cpr_slot == carrier_a;
  wire a_applied_0 = g_copy[0].cpr_applied_valid && g_copy[0].cpr_applied_slot == carrier_a;
  wire a_applied_1 = g_copy[1].cpr_applied_valid && g_copy[1].cpr_applied_slot == carrier_a;
  wire [36:0] a_payload_0 = {
    g_copy[0].cpr_first, g_copy[0].cpr_apply, g_copy[0].cpr_tlock, g_copy[0].cpr_clock,
    g_copy[0].cpr_i, g_copy[0].cpr_q
  };
  wire [36:0] a_payload_1 = {
    g_copy[1].cpr_first, g_copy[1].cpr_apply, g_copy[1].cpr_tlock, g_copy[1].cpr_clock,
    g_copy[1].cpr_i, g_copy[1].cpr_q
  };
  wire [33:0] a_readback_0 = {
    g_copy[0].cpr_lock[carrier_a], g_copy[0].cpr_acquiring[carrier_a], g_copy[0].cpr_freq[32*carrier_a+:32]
  };
  wire [33:0] a_readback_1 = {
    g_copy[1].cpr_lock[carrier_a], g_copy[1].cpr_acquiring[carrier_a], g_copy[1].cpr_freq[32*carrier_a+:32]
  };

  always @* begin
    if (checking) begin
      pzl_formal_iso_cpr_pre: assert (a_pre_0 == a_pre_1);
      pzl_formal_iso_cpr_token: assert (a_out_0 == a_out_1);
      if (a_out_0) pzl_formal_iso_cpr_payload: assert (a_payload_0 == a_payload_1);
      pzl_formal_iso_cpr_applied: assert (a_applied_0 == a_applied_1);
      pzl_formal_iso_cpr_readback: assert (a_readback_0 == a_readback_1);
    end
  end

`ifndef SPEC_ONLY
  // relational state: a's tokens, rows and load state match in both copies
  reg stages_match;
  reg data_match;
  reg cuts_match;

  always @* begin
    stages_match = 1'b1;
    data_match   = 1'b1;
    cuts_match   = 1'b1;
    for (int stage = 0; stage <= LAST; stage++) begin
      if (g_copy[0].is_a[stage] != g_copy[1].is_a[stage]) stages_match = 1'b0;
      if (stage <= OUT && g_copy[0].is_a[stage] && g_copy[0].stage_flags[stage] != g_copy[1].stage_flags[stage])
        stages_match = 1'b0;
    end
    if (g_copy[0].is_a[0] && g_copy[0].data != g_copy[1].data) data_match = 1'b0;
    for (int stage = 1; stage <= LAST; stage++) begin
      if (g_copy[0].is_a[stage] && g_copy[0].stage_data[stage] != g_copy[1].stage_data[stage]) data_match = 1'b0;
    end
    for (int stage = 2; stage <= DETECT_LATE; stage++) begin
      if (g_copy[0].is_a[stage] && !entry_equal[stage-1]) cuts_match = 1'b0;
    end
    if (g_copy[0].is_a[3] && !fold_in_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[4] && !sector_in_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[8] && !fll_in_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[12] && !gain_in_equal) cuts_match = 1'b0;
    for (int stage = DEROTATE + 1; stage <= DETECT_LATE; stage++) begin
      if (g_copy[0].is_a[stage] && !z_equal[stage-DEROTATE-1]) cuts_match = 1'b0;
    end
    for (int stage = DETECT_EARLY + 1; stage <= DETECT_LATE; stage++) begin
      if (g_copy[0].is_a[stage] && !acq_equal[stage-DETECT_EARLY-1]) cuts_match = 1'b0;
    end
  end

  // at most one token of carrier a is inside the unit, and it restarts the loop unless a token wrote before it
  reg a_stage_ok;

  always @* begin
    a_stage_ok = 1'b1;
    if (!a_seen && (g_copy[0].is_a[LAST:1] != '0 || a_context_written)) a_stage_ok = 1'b0;
    if (a_seen && a_since > 6'(WRITE) && !a_context_written) a_stage_ok = 1'b0;
    if (a_since == 6'd0 || (a_seen && a_since <= 6'(LAST) && !g_copy[0].is_a[a_since[3:0]])) a_stage_ok = 1'b0;
    if (g_copy[0].is_a[0] && a_since < 6'(SPACING)) a_stage_ok = 1'b0;
    for (int stage = 1; stage <= LAST; stage++) begin
      if (g_copy[0].is_a[stage] && a_since != 6'(stage)) a_stage_ok = 1'b0;
    end
    for (int stage = 0; stage <= OUT; stage++) begin
      if (g_copy[0].is_a[stage] && !g_copy[0].stage_flags[stage][2] && !a_context_written) a_stage_ok = 1'b0;
    end
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_cpr_spacing_state: assert (a_stage_ok);
      pzl_formal_iso_cpr_stage_state: assert (stages_match);
      pzl_formal_iso_cpr_data_state: assert (data_match);
      pzl_formal_iso_cpr_cut_state: assert (cuts_match);
      if (a_context_written) pzl_formal_iso_cpr_context_state: assert (g_copy[0].context_row == g_copy[1].context_row);
      if (!g_copy[0].owed && !g_copy[1].owed)
        pzl_formal_iso_cpr_active_state: assert (g_copy[0].active_written == g_copy[1].active_written
                                                 && (!g_copy[0].active_written
                                                     || g_copy[0].active_row == g_copy[1].active_row));
      if (g_copy[0].is_a[0])
        pzl_formal_iso_cpr_entry_state: assert (g_copy[0].active_s0 == g_copy[1].active_s0
                                                && (!a_context_written
                                                    || g_copy[0].context_s0 == g_copy[1].context_s0));
    end
  end
`endif

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_iso_cpr_token: cover (a_out_0 && g_copy[0].b_since != g_copy[1].b_since);
      pzl_formal_cover_iso_cpr_drain: cover (g_copy[0].owed != g_copy[1].owed);
    end
  end
`endif

`ifndef SPEC_ONLY
  // the harness starts from its initial values in the reset cycle
  always @* begin
    pzl_formal_iso_cpr_reset_state: assert (rst_n ? started
                                              : !started && !a_direct_q && a_since == SINCE_MAX && !a_seen
                                                && !a_context_written && !a_pre_valid
                                                && !g_copy[0].b_pre_valid && !g_copy[1].b_pre_valid
                                                && !g_copy[0].valid && !g_copy[1].valid
                                                && g_copy[0].b_since == SINCE_MAX && g_copy[1].b_since == SINCE_MAX);
  end
`endif

endmodule
