module pzl_formal_iso_demap (
    input wire [  2:0] carrier_a_in,
    input wire [  2:0] carrier_b_in,
    input wire         a_valid,
    input wire         a_first,
    input wire         a_apply,
    input wire [ 33:0] a_data,
    input wire [ 31:0] a_cfg,
    input wire [ 47:0] a_apsk,
    input wire         a_direct,
    input wire [  1:0] b_valid,
    input wire [  1:0] b_first,
    input wire [  1:0] b_apply,
    input wire [ 67:0] b_data,
    input wire [511:0] other_cfg,
    input wire [767:0] other_apsk,
    input wire [ 15:0] other_direct,
    input wire [ 31:0] llr_scale,
    input wire [ 31:0] est
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam COPIES = 2;
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam LAST = PZL_DMP_LAT - 1;
  localparam TOKEN_W = 8;
  localparam TOKEN_SLOT_LSB = 5;
  localparam [6:0] SINCE_MAX = 7'd127;
  localparam MOD_W = 2;
  localparam HEAD_W = MOD_W + PZL_DMP_APSK_W;
  localparam STAGE_DATA_W = 1024;
  localparam METRIC_IN = PZL_DMP_METRIC_STAGE;
  localparam METRIC_OUT = PZL_DMP_EST_STAGE + 3;
  localparam AMP_OUT = PZL_DMP_AMP_STAGE + 1;
  localparam SQRT_IN = 7;
  localparam ROOT = SQRT_IN + PZL_DMP_SQRT_LAT;
  localparam AMP_ROOT = ROOT + PZL_DMP_SQRT_LAT;
  localparam RECIP_IN = ROOT + 2;
  localparam RECIP = RECIP_IN + PZL_DMP_RECIP_LAT;
  localparam DELAY = PZL_DMP_SQRT_LAT;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // carriers chosen once
  reg               started = 1'b0;
  reg  [SLOT_W-1:0] carrier_a_q;
  reg  [SLOT_W-1:0] carrier_b_q;
  wire [SLOT_W-1:0] carrier_a = started ? carrier_a_q : carrier_a_in;
  wire [SLOT_W-1:0] carrier_b = started ? carrier_b_q : carrier_b_in;

  always @(posedge clk) begin
    started     <= 1'b1;
    carrier_a_q <= carrier_a;
    carrier_b_q <= carrier_b;
  end

  always @* assume (carrier_a != carrier_b);

  // carrier a and the global registers, the same in both copies
  reg         a_pre_valid = 1'b0;
  reg         a_direct_q = 1'b0;
  reg  [31:0] a_cfg_q;
  reg  [47:0] a_apsk_q;
  reg  [31:0] a_cfg_last;
  reg  [47:0] a_apsk_last;
  reg  [31:0] llr_scale_q;
  reg  [31:0] est_q;

  always @(posedge clk) begin
    a_pre_valid <= a_valid && rst_n;
    a_direct_q  <= a_direct && rst_n;
    a_cfg_q     <= a_cfg;
    a_apsk_q    <= a_apsk;
    a_cfg_last  <= a_cfg_q;
    a_apsk_last <= a_apsk_q;
    llr_scale_q <= llr_scale;
    est_q       <= est;
  end

  wire [HEAD_W-1:0] a_head = {a_cfg_q[PZL_CFG_MOD_LSB+:MOD_W], a_apsk_q};

  // pzl_ctx keeps the shadows locked until every owed row is loaded, which
  // pzl_formal_iso_load proves for the load lag
  wire a_owed = g_copy[0].head_owed || g_copy[1].head_owed || g_copy[0].radii_owed || g_copy[1].radii_owed;

  always @* begin
    if (a_owed) assume (a_cfg_q == a_cfg_last && a_apsk_q == a_apsk_last);
  end

  // symbols of one carrier are at least 2N cycles apart, and the carrier is
  // applied before its first symbol
  reg [6:0] a_since = SINCE_MAX;
  reg       a_applied = 1'b0;
  wire      a_token = g_copy[0].valid && g_copy[0].slot == carrier_a;

  always @(posedge clk) begin
    if (a_token) a_since <= 7'd1;
    else if (a_since != SINCE_MAX) a_since <= a_since + 1'b1;
    if (a_direct_q) a_applied <= 1'b1;
  end

  always @* begin
    if (checking && a_pre_valid) assume (a_since >= 7'(SPACING - 1) && !a_token && a_applied);
  end

  // a direct apply is issued only when no token of the carrier is inside the pipeline
  always @* begin
    if (checking && a_direct_q) assume (!a_pre_valid && !a_token && g_copy[0].is_a == '0);
  end

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    reg                       b_pre_valid = 1'b0;
    reg                       valid = 1'b0;
    reg [         SLOT_W-1:0] slot;
    reg                       first;
    reg                       apply;
    reg [               33:0] data;
    reg [32*NUM_CARRIERS-1:0] shadow_cfg;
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
      data         <= a_pre_valid ? a_data : b_data[34*k+:34];
      direct_apply <= rst_n ? (other_direct[8*k+:8] & ~mask_1) | (a_direct ? mask_1 : 8'd0) : 8'd0;
    end

    // the carrier's own slice comes from a, every other slice is free per copy
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_slice
      always @(posedge clk) begin
        shadow_cfg[32*c+:32]  <= c == carrier_a ? a_cfg : other_cfg[256*k+32*c+:32];
        shadow_apsk[48*c+:48] <= c == carrier_a ? a_apsk : other_apsk[384*k+48*c+:48];
      end
    end

    // one token a cycle
    always @* assume (!(a_pre_valid && b_pre_valid));

    // spacing of carrier b
    reg [6:0] b_since = SINCE_MAX;
    wire      b_token = valid && slot == carrier_b;

    always @(posedge clk) begin
      if (b_token) b_since <= 7'd1;
      else if (b_since != SINCE_MAX) b_since <= b_since + 1'b1;
    end

    always @* begin
      if (checking && b_pre_valid) assume (b_since >= 7'(SPACING - 1) && !b_token);
    end

    wire                       dmp_valid;
    wire [         SLOT_W-1:0] dmp_slot;
    wire                       dmp_apply;
    wire [               23:0] dmp_llr;
    wire [                3:0] dmp_hard;
    wire [                1:0] dmp_mod;
    wire                       dmp_tlock;
    wire                       dmp_clock;
    wire                       dmp_applied_valid;
    wire [         SLOT_W-1:0] dmp_applied_slot;
    wire [16*NUM_CARRIERS-1:0] dmp_esn0;

    pzl_demap #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_demap (
        .clk              (clk),
        .rst_n            (rst_n),
        .cpr_pre_valid    (pre_valid),
        .cpr_pre_slot     (pre_slot),
        .cpr_valid        (valid),
        .cpr_slot         (slot),
        .cpr_first        (first),
        .cpr_apply        (apply),
        .cpr_i            (data[15:0]),
        .cpr_q            (data[31:16]),
        .cpr_tlock        (data[32]),
        .cpr_clock        (data[33]),
        .ctx_shadow_cfg   (shadow_cfg),
        .ctx_shadow_apsk  (shadow_apsk),
        .ctx_direct_apply (direct_apply),
        .ctx_llr_scale    (llr_scale_q),
        .ctx_est          (est_q),
        .dmp_valid        (dmp_valid),
        .dmp_slot         (dmp_slot),
        .dmp_apply        (dmp_apply),
        .dmp_llr          (dmp_llr),
        .dmp_hard         (dmp_hard),
        .dmp_mod          (dmp_mod),
        .dmp_tlock        (dmp_tlock),
        .dmp_clock        (dmp_clock),
        .dmp_applied_valid(dmp_applied_valid),
        .dmp_applied_slot (dmp_applied_slot),
        .dmp_esn0         (dmp_esn0)
    );

    // token stages d0 to d51
    wire [LAST:0] stage_valid;
    wire [TOKEN_W-1:0] stage_token[LAST+1];
    wire [LAST:0] is_a;

    assign stage_valid[0] = u_demap.valid_d0;
    assign stage_token[0] = u_demap.token_pipe[0];
    assign stage_valid[LAST] = u_demap.valid_q;
    assign stage_token[LAST] = u_demap.token_q;

    for (genvar stage = 1; stage < LAST; stage++) begin : g_stage
      assign stage_valid[stage] = u_demap.valid_pipe[stage];
      assign stage_token[stage] = u_demap.token_pipe[stage];
    end

    for (genvar stage = 0; stage <= LAST; stage++) begin : g_is_a
      assign is_a[stage] = stage_valid[stage] && stage_token[stage][TOKEN_SLOT_LSB+:SLOT_W] == carrier_a;
    end

    // rows and valid bits of carrier a
    wire head_owed = u_demap.head_owed[carrier_a];
    wire radii_owed = u_demap.radii_owed[carrier_a];
    wire [HEAD_W-1:0] head_row = u_demap.u_head_ram.g_flops.row_data[carrier_a*HEAD_W+:HEAD_W];
    wire [PZL_DMP_RADII_W-1:0] radii_row =
        u_demap.u_radii_ram.g_flops.row_data[carrier_a*PZL_DMP_RADII_W+:PZL_DMP_RADII_W];
    wire average_valid = u_demap.u_avg.word_valid[carrier_a];
    wire [PZL_DMP_AVG_WORD_W-1:0] average_row =
        u_demap.u_avg.u_average_ram.g_flops.row_data[carrier_a*PZL_DMP_AVG_WORD_W+:PZL_DMP_AVG_WORD_W];
    wire amp_valid = u_demap.u_est.amp_valid[carrier_a];
    wire [PZL_DMP_AMP_WORD_W-1:0] amp_row =
        u_demap.u_est.u_amp_ram.g_flops.row_data[carrier_a*PZL_DMP_AMP_WORD_W+:PZL_DMP_AMP_WORD_W];
    wire scale_valid = u_demap.u_est.scale_valid[carrier_a];
    wire [PZL_DMP_SCALE_WORD_W-1:0] scale_row =
        u_demap.u_est.u_scale_ram.g_flops.row_data[carrier_a*PZL_DMP_SCALE_WORD_W+:PZL_DMP_SCALE_WORD_W];
    wire [PZL_DMP_ESN0_W-1:0] esn0_row = dmp_esn0[carrier_a*PZL_DMP_ESN0_W+:PZL_DMP_ESN0_W];

    // inputs and outputs of the cut blocks
    wire [2*PZL_DATA_W+MOD_W+PZL_DMP_RADII_W-1:0] metric_in = {
      u_demap.mod_d36, u_demap.z_i_pipe[METRIC_IN], u_demap.z_q_pipe[METRIC_IN], u_demap.radii_d36
    };
    wire [PZL_DMP_ROOT_W+PZL_DMP_PAIR_W-1:0] metric_late_in = {u_demap.amplitude_d40, u_demap.pairs_d40};
    wire [PZL_NUM_LLR*PZL_DMP_COEF_W+PZL_NUM_LLR-1:0] metric_out = {
      u_demap.point_coef_d47, u_demap.point_hard_d47
    };
    wire [PZL_DMP_RADICAND_W-1:0] signal_in = u_demap.u_est.radicand_d7;
    wire [PZL_DMP_ROOT_W-1:0] signal_root = u_demap.u_est.signal_root;
    wire [PZL_DMP_ROOT_W-1:0] amplitude = u_demap.u_est.amplitude;
    wire [PZL_DMP_ROOT_W-1:0] recip_in = u_demap.u_est.noise_normalized_d25;
    wire [PZL_DMP_ROOT_W-1:0] reciprocal = u_demap.u_est.reciprocal;

`ifndef SPEC_ONLY
    // the copy's own registers of carrier a follow the shared inputs
    always @* begin
      if (checking)
        pzl_formal_iso_dmp_input_state: assert (shadow_cfg[32*carrier_a+:32] == a_cfg_q
                                                && shadow_apsk[48*carrier_a+:48] == a_apsk_q
                                                && direct_apply[carrier_a] == a_direct_q);
    end

    // copies of the token valid and slot inside the average and estimate blocks
    always @* begin
      if (checking)
        pzl_formal_iso_dmp_copy_state: assert (
            u_demap.u_avg.valid_pipe == u_demap.valid_pipe[PZL_DMP_AVG_WRITE_STAGE:1]
            && u_demap.u_est.valid_pipe == u_demap.valid_pipe[PZL_DMP_HOLD_STAGE:1]
            && (!stage_valid[PZL_DMP_AMP_STAGE]
                || u_demap.u_est.slot_d39 == stage_token[PZL_DMP_AMP_STAGE][TOKEN_SLOT_LSB+:SLOT_W])
            && (!stage_valid[PZL_DMP_HOLD_STAGE]
                || u_demap.u_est.slot_d43 == stage_token[PZL_DMP_HOLD_STAGE][TOKEN_SLOT_LSB+:SLOT_W]));
    end
`endif

    // operands and results of the products, one cycle apart except the scale product
    wire [2*PZL_DATA_W-1:0] square_in = {u_demap.z_i_d0, u_demap.z_q_d0};
    wire [PZL_DMP_ENERGY_W*2-3:0] square_out = {u_demap.u_avg.square_i_d1, u_demap.u_avg.square_q_d1};
    wire [PZL_DMP_P2_W-1:0] p4_in = u_demap.u_avg.p2_d3;
    wire [PZL_DMP_P4_W-1:0] p4_out = u_demap.u_avg.p4_d4;
    wire [PZL_DMP_MANT_W-1:0] mantissa_in = u_demap.u_est.mantissa_d3;
    wire [2*PZL_DMP_MANT_W-1:0] mantissa_out = u_demap.u_est.mantissa_square_d4;
    wire [PZL_DMP_RADICAND_W-1+PZL_DMP_CONST_W-1:0] radicand_in = {
      u_demap.u_est.radicand_d5, u_demap.u_est.ka_factor_pipe[5]
    };
    wire [2*PZL_DMP_RADICAND_W-2:0] radicand_out = {
      u_demap.u_est.radicand_high_product_d6, u_demap.u_est.radicand_low_product_d6
    };
    wire [PZL_DMP_K_W+PZL_DMP_SCALE_W-1:0] scale_in = {u_demap.constant_d1, u_demap.scale_d1};
    wire [PZL_DMP_KS_W-1:0] scale_out = u_demap.scale_product_d1;
    wire [3*PZL_DMP_ROOT_W-1:0] gain_in = {
      u_demap.u_est.amplitude_pipe[RECIP], u_demap.u_est.signal_pipe[RECIP], reciprocal
    };
    wire [4*PZL_DMP_ROOT_W-1:0] gain_out = {u_demap.u_est.gain_product_d42, u_demap.u_est.esn0_product_d42};
    wire [2*PZL_DMP_GAIN_W-1:0] factor_in = {u_demap.scale_pipe[PZL_DMP_EST_STAGE], u_demap.gain_d44};
    wire [PZL_DMP_F_W-1:0] factor_out = u_demap.factor_d45;
    wire [PZL_NUM_LLR*(PZL_DMP_COEF_W+1)+2*PZL_DATA_W+MOD_W+PZL_DMP_FM_W-1:0] llr_in = {
      u_demap.point_coef_d47, u_demap.point_hard_d47, u_demap.z_i_d47, u_demap.z_q_d47, u_demap.mod_d47,
      u_demap.mantissa_d47
    };
    wire [PZL_NUM_LLR*PZL_DMP_LLR_PROD_W-1:0] llr_out = {
      u_demap.product_d48[0], u_demap.product_d48[1], u_demap.product_d48[2], u_demap.product_d48[3]
    };

    // pipeline data of the token in each stage
    wire [STAGE_DATA_W-1:0] stage_data[LAST+1];

    assign stage_data[0] = STAGE_DATA_W'({
      u_demap.est_cfg_d0, u_demap.first_d0, u_demap.scale_d0, u_demap.z_i_d0, u_demap.z_q_d0
    });
    assign stage_data[1] = STAGE_DATA_W'({
      u_demap.constant_d1, u_demap.count_d1, u_demap.g_first[1].data_q, u_demap.g_z_i[1].data_q,
      u_demap.g_z_q[1].data_q, u_demap.m2_d1, u_demap.m4_d1, u_demap.scale_d1, u_demap.u_avg.shift_d1,
      u_demap.u_avg.square_i_d1, u_demap.u_avg.square_q_d1, u_demap.u_est.floor_d1,
      u_demap.u_est.ka_factor_d1, u_demap.u_est.m2_min_d1
    });
    assign stage_data[2] = STAGE_DATA_W'({
      u_demap.g_first[2].data_q, u_demap.g_scale[2].data_q, u_demap.g_z_i[2].data_q,
      u_demap.g_z_q[2].data_q, u_demap.u_avg.energy_d2, u_demap.u_avg.g_count[2].data_q,
      u_demap.u_avg.m2_d2, u_demap.u_avg.m4_d2, u_demap.u_avg.weight_d2,
      u_demap.u_est.g_floor[2].data_q, u_demap.u_est.g_ka_factor[2].data_q,
      u_demap.u_est.g_use_estimate[2].data_q, u_demap.u_est.m2_d2, u_demap.u_est.m4_d2,
      u_demap.u_est.pairs_d2
    });
    assign stage_data[3] = STAGE_DATA_W'({
      u_demap.g_first[3].data_q, u_demap.g_scale[3].data_q, u_demap.g_z_i[3].data_q,
      u_demap.g_z_q[3].data_q, u_demap.u_avg.g_count[3].data_q, u_demap.u_avg.g_m2[3].data_q,
      u_demap.u_avg.g_m4[3].data_q, u_demap.u_avg.g_weight[3].data_q, u_demap.u_avg.m2_difference_d3,
      u_demap.u_avg.p2_d3, u_demap.u_est.g_floor[3].data_q, u_demap.u_est.g_ka_factor[3].data_q,
      u_demap.u_est.g_pairs[3].data_q, u_demap.u_est.g_use_estimate[3].data_q,
      u_demap.u_est.mantissa_d3, u_demap.u_est.x_d3
    });
    assign stage_data[4] = STAGE_DATA_W'({
      u_demap.g_first[4].data_q, u_demap.g_scale[4].data_q, u_demap.g_z_i[4].data_q,
      u_demap.g_z_q[4].data_q, u_demap.u_avg.g_count[4].data_q, u_demap.u_avg.g_m2[4].data_q,
      u_demap.u_avg.g_m4[4].data_q, u_demap.u_avg.g_weight[4].data_q, u_demap.u_avg.m2_rounded_d4,
      u_demap.u_avg.p4_d4, u_demap.u_est.g_floor[4].data_q, u_demap.u_est.g_ka_factor[4].data_q,
      u_demap.u_est.g_mantissa[4].data_q, u_demap.u_est.g_pairs[4].data_q,
      u_demap.u_est.g_use_estimate[4].data_q, u_demap.u_est.mantissa_square_d4, u_demap.u_est.x_d4
    });
    assign stage_data[5] = STAGE_DATA_W'({
      u_demap.g_first[5].data_q, u_demap.g_scale[5].data_q, u_demap.g_z_i[5].data_q,
      u_demap.g_z_q[5].data_q, u_demap.u_avg.g_count[5].data_q, u_demap.u_avg.g_m2[5].data_q,
      u_demap.u_avg.g_m4[5].data_q, u_demap.u_avg.g_weight[5].data_q, u_demap.u_avg.m2_step_d5,
      u_demap.u_avg.m4_borrow_d5, u_demap.u_avg.m4_current_high_d5, u_demap.u_avg.m4_low_difference_d5,
      u_demap.u_avg.m4_target_high_d5, u_demap.u_est.g_floor[5].data_q,
      u_demap.u_est.g_ka_factor[5].data_q, u_demap.u_est.g_mantissa[5].data_q,
      u_demap.u_est.g_pairs[5].data_q, u_demap.u_est.g_use_estimate[5].data_q,
      u_demap.u_est.radicand_d5
    });
    assign stage_data[6] = STAGE_DATA_W'({
      u_demap.g_first[6].data_q, u_demap.g_scale[6].data_q, u_demap.g_z_i[6].data_q,
      u_demap.g_z_q[6].data_q, u_demap.u_avg.g_count[6].data_q, u_demap.u_avg.g_m2_next[6].data_q,
      u_demap.u_avg.g_m4[6].data_q, u_demap.u_avg.g_weight[6].data_q, u_demap.u_avg.m4_difference_d6,
      u_demap.u_est.g_floor[6].data_q, u_demap.u_est.g_mantissa[6].data_q,
      u_demap.u_est.g_pairs[6].data_q, u_demap.u_est.g_use_estimate[6].data_q,
      u_demap.u_est.radicand_high_product_d6, u_demap.u_est.radicand_low_product_d6
    });
    assign stage_data[7] = STAGE_DATA_W'({
      u_demap.g_first[7].data_q, u_demap.g_scale[7].data_q, u_demap.g_z_i[7].data_q,
      u_demap.g_z_q[7].data_q, u_demap.u_avg.g_count[7].data_q, u_demap.u_avg.g_m2_next[7].data_q,
      u_demap.u_avg.g_m4[7].data_q, u_demap.u_avg.g_weight[7].data_q,
      u_demap.u_avg.m4_difference_high_d7, u_demap.u_avg.m4_low_rounded_d7,
      u_demap.u_avg.m4_round_carry_d7, u_demap.u_est.g_floor[7].data_q,
      u_demap.u_est.g_mantissa[7].data_q, u_demap.u_est.g_pairs[7].data_q,
      u_demap.u_est.g_use_estimate[7].data_q, u_demap.u_est.radicand_d7
    });
    assign stage_data[8] = STAGE_DATA_W'({
      u_demap.g_first[8].data_q, u_demap.g_scale[8].data_q, u_demap.g_z_i[8].data_q,
      u_demap.g_z_q[8].data_q, u_demap.u_avg.g_count[8].data_q, u_demap.u_avg.g_m2_next[8].data_q,
      u_demap.u_avg.g_m4[8].data_q, u_demap.u_avg.g_weight[8].data_q, u_demap.u_avg.m4_rounded_d8,
      u_demap.u_est.g_floor[8].data_q, u_demap.u_est.g_mantissa[8].data_q,
      u_demap.u_est.g_pairs[8].data_q, u_demap.u_est.g_use_estimate[8].data_q
    });
    assign stage_data[9] = STAGE_DATA_W'({
      u_demap.g_first[9].data_q, u_demap.g_scale[9].data_q, u_demap.g_z_i[9].data_q,
      u_demap.g_z_q[9].data_q, u_demap.u_avg.g_count[9].data_q, u_demap.u_avg.g_m2_next[9].data_q,
      u_demap.u_avg.g_m4[9].data_q, u_demap.u_avg.m4_step_d9, u_demap.u_est.g_floor[9].data_q,
      u_demap.u_est.g_mantissa[9].data_q, u_demap.u_est.g_pairs[9].data_q,
      u_demap.u_est.g_use_estimate[9].data_q
    });
    assign stage_data[10] = STAGE_DATA_W'({
      u_demap.g_first[10].data_q, u_demap.g_scale[10].data_q, u_demap.g_z_i[10].data_q,
      u_demap.g_z_q[10].data_q, u_demap.u_avg.g_count[10].data_q, u_demap.u_avg.g_m2_next[10].data_q,
      u_demap.u_avg.g_m4[10].data_q, u_demap.u_avg.m4_low_next_d10, u_demap.u_avg.m4_step_high_d10,
      u_demap.u_avg.m4_sum_carry_d10, u_demap.u_est.g_floor[10].data_q,
      u_demap.u_est.g_mantissa[10].data_q, u_demap.u_est.g_pairs[10].data_q,
      u_demap.u_est.g_use_estimate[10].data_q
    });
    assign stage_data[11] = STAGE_DATA_W'({
      u_demap.g_first[11].data_q, u_demap.g_scale[11].data_q, u_demap.g_z_i[11].data_q,
      u_demap.g_z_q[11].data_q, u_demap.u_est.g_floor[11].data_q, u_demap.u_est.g_mantissa[11].data_q,
      u_demap.u_est.g_pairs[11].data_q, u_demap.u_est.g_use_estimate[11].data_q
    });
    assign stage_data[12] = STAGE_DATA_W'({
      u_demap.g_first[12].data_q, u_demap.g_scale[12].data_q, u_demap.g_z_i[12].data_q,
      u_demap.g_z_q[12].data_q, u_demap.u_est.g_floor[12].data_q, u_demap.u_est.g_mantissa[12].data_q,
      u_demap.u_est.g_pairs[12].data_q, u_demap.u_est.g_use_estimate[12].data_q
    });
    assign stage_data[13] = STAGE_DATA_W'({
      u_demap.g_first[13].data_q, u_demap.g_scale[13].data_q, u_demap.g_z_i[13].data_q,
      u_demap.g_z_q[13].data_q, u_demap.u_est.g_floor[13].data_q, u_demap.u_est.g_mantissa[13].data_q,
      u_demap.u_est.g_pairs[13].data_q, u_demap.u_est.g_use_estimate[13].data_q
    });
    assign stage_data[14] = STAGE_DATA_W'({
      u_demap.g_first[14].data_q, u_demap.g_scale[14].data_q, u_demap.g_z_i[14].data_q,
      u_demap.g_z_q[14].data_q, u_demap.u_est.g_floor[14].data_q, u_demap.u_est.g_mantissa[14].data_q,
      u_demap.u_est.g_pairs[14].data_q, u_demap.u_est.g_use_estimate[14].data_q
    });
    assign stage_data[15] = STAGE_DATA_W'({
      u_demap.g_first[15].data_q, u_demap.g_scale[15].data_q, u_demap.g_z_i[15].data_q,
      u_demap.g_z_q[15].data_q, u_demap.u_est.g_floor[15].data_q, u_demap.u_est.g_mantissa[15].data_q,
      u_demap.u_est.g_pairs[15].data_q, u_demap.u_est.g_use_estimate[15].data_q
    });
    assign stage_data[16] = STAGE_DATA_W'({
      u_demap.g_first[16].data_q, u_demap.g_scale[16].data_q, u_demap.g_z_i[16].data_q,
      u_demap.g_z_q[16].data_q, u_demap.u_est.g_floor[16].data_q, u_demap.u_est.g_mantissa[16].data_q,
      u_demap.u_est.g_pairs[16].data_q, u_demap.u_est.g_use_estimate[16].data_q
    });
    assign stage_data[17] = STAGE_DATA_W'({
      u_demap.g_first[17].data_q, u_demap.g_scale[17].data_q, u_demap.g_z_i[17].data_q,
      u_demap.g_z_q[17].data_q, u_demap.u_est.g_floor[17].data_q, u_demap.u_est.g_mantissa[17].data_q,
      u_demap.u_est.g_pairs[17].data_q, u_demap.u_est.g_use_estimate[17].data_q
    });
    assign stage_data[18] = STAGE_DATA_W'({
      u_demap.g_first[18].data_q, u_demap.g_scale[18].data_q, u_demap.g_z_i[18].data_q,
      u_demap.g_z_q[18].data_q, u_demap.u_est.g_floor[18].data_q, u_demap.u_est.g_mantissa[18].data_q,
      u_demap.u_est.g_pairs[18].data_q, u_demap.u_est.g_use_estimate[18].data_q
    });
    assign stage_data[19] = STAGE_DATA_W'({
      u_demap.g_first[19].data_q, u_demap.g_scale[19].data_q, u_demap.g_z_i[19].data_q,
      u_demap.g_z_q[19].data_q, u_demap.u_est.g_floor[19].data_q, u_demap.u_est.g_mantissa[19].data_q,
      u_demap.u_est.g_pairs[19].data_q, u_demap.u_est.g_use_estimate[19].data_q
    });
    assign stage_data[20] = STAGE_DATA_W'({
      u_demap.g_first[20].data_q, u_demap.g_scale[20].data_q, u_demap.g_z_i[20].data_q,
      u_demap.g_z_q[20].data_q, u_demap.u_est.g_floor[20].data_q, u_demap.u_est.g_mantissa[20].data_q,
      u_demap.u_est.g_pairs[20].data_q, u_demap.u_est.g_use_estimate[20].data_q
    });
    assign stage_data[21] = STAGE_DATA_W'({
      u_demap.g_first[21].data_q, u_demap.g_scale[21].data_q, u_demap.g_z_i[21].data_q,
      u_demap.g_z_q[21].data_q, u_demap.u_est.g_floor[21].data_q, u_demap.u_est.g_mantissa[21].data_q,
      u_demap.u_est.g_pairs[21].data_q, u_demap.u_est.g_use_estimate[21].data_q
    });
    assign stage_data[22] = STAGE_DATA_W'({
      u_demap.g_first[22].data_q, u_demap.g_scale[22].data_q, u_demap.g_z_i[22].data_q,
      u_demap.g_z_q[22].data_q, u_demap.u_est.g_mantissa[22].data_q, u_demap.u_est.g_pairs[22].data_q,
      u_demap.u_est.g_use_estimate[22].data_q, u_demap.u_est.noise_floor_d22
    });
    assign stage_data[23] = STAGE_DATA_W'({
      u_demap.g_first[23].data_q, u_demap.g_scale[23].data_q, u_demap.g_z_i[23].data_q,
      u_demap.g_z_q[23].data_q, u_demap.u_est.floor_margin_d23, u_demap.u_est.g_mantissa[23].data_q,
      u_demap.u_est.g_pairs[23].data_q, u_demap.u_est.g_use_estimate[23].data_q,
      u_demap.u_est.noise_floor_d23
    });
    assign stage_data[24] = STAGE_DATA_W'({
      u_demap.g_first[24].data_q, u_demap.g_scale[24].data_q, u_demap.g_z_i[24].data_q,
      u_demap.g_z_q[24].data_q, u_demap.u_est.g_pairs[24].data_q, u_demap.u_est.g_signal[24].data_q,
      u_demap.u_est.g_use_estimate[24].data_q, u_demap.u_est.noise_d24
    });
    assign stage_data[25] = STAGE_DATA_W'({
      u_demap.g_first[25].data_q, u_demap.g_scale[25].data_q, u_demap.g_z_i[25].data_q,
      u_demap.g_z_q[25].data_q, u_demap.u_est.g_noise_exponent[25].data_q,
      u_demap.u_est.g_pairs[25].data_q, u_demap.u_est.g_signal[25].data_q,
      u_demap.u_est.g_use_estimate[25].data_q, u_demap.u_est.noise_normalized_d25
    });
    assign stage_data[26] = STAGE_DATA_W'({
      u_demap.g_first[26].data_q, u_demap.g_scale[26].data_q, u_demap.g_z_i[26].data_q,
      u_demap.g_z_q[26].data_q, u_demap.u_est.g_noise_exponent[26].data_q,
      u_demap.u_est.g_pairs[26].data_q, u_demap.u_est.g_signal[26].data_q,
      u_demap.u_est.g_use_estimate[26].data_q
    });
    assign stage_data[27] = STAGE_DATA_W'({
      u_demap.g_first[27].data_q, u_demap.g_scale[27].data_q, u_demap.g_z_i[27].data_q,
      u_demap.g_z_q[27].data_q, u_demap.u_est.g_noise_exponent[27].data_q,
      u_demap.u_est.g_pairs[27].data_q, u_demap.u_est.g_signal[27].data_q,
      u_demap.u_est.g_use_estimate[27].data_q
    });
    assign stage_data[28] = STAGE_DATA_W'({
      u_demap.g_first[28].data_q, u_demap.g_scale[28].data_q, u_demap.g_z_i[28].data_q,
      u_demap.g_z_q[28].data_q, u_demap.u_est.g_noise_exponent[28].data_q,
      u_demap.u_est.g_pairs[28].data_q, u_demap.u_est.g_signal[28].data_q,
      u_demap.u_est.g_use_estimate[28].data_q
    });
    assign stage_data[29] = STAGE_DATA_W'({
      u_demap.g_first[29].data_q, u_demap.g_scale[29].data_q, u_demap.g_z_i[29].data_q,
      u_demap.g_z_q[29].data_q, u_demap.u_est.g_noise_exponent[29].data_q,
      u_demap.u_est.g_pairs[29].data_q, u_demap.u_est.g_signal[29].data_q,
      u_demap.u_est.g_use_estimate[29].data_q
    });
    assign stage_data[30] = STAGE_DATA_W'({
      u_demap.g_first[30].data_q, u_demap.g_scale[30].data_q, u_demap.g_z_i[30].data_q,
      u_demap.g_z_q[30].data_q, u_demap.u_est.g_noise_exponent[30].data_q,
      u_demap.u_est.g_pairs[30].data_q, u_demap.u_est.g_signal[30].data_q,
      u_demap.u_est.g_use_estimate[30].data_q
    });
    assign stage_data[31] = STAGE_DATA_W'({
      u_demap.g_first[31].data_q, u_demap.g_scale[31].data_q, u_demap.g_z_i[31].data_q,
      u_demap.g_z_q[31].data_q, u_demap.u_est.g_noise_exponent[31].data_q,
      u_demap.u_est.g_pairs[31].data_q, u_demap.u_est.g_signal[31].data_q,
      u_demap.u_est.g_use_estimate[31].data_q
    });
    assign stage_data[32] = STAGE_DATA_W'({
      u_demap.g_first[32].data_q, u_demap.g_scale[32].data_q, u_demap.g_z_i[32].data_q,
      u_demap.g_z_q[32].data_q, u_demap.u_est.g_noise_exponent[32].data_q,
      u_demap.u_est.g_pairs[32].data_q, u_demap.u_est.g_signal[32].data_q,
      u_demap.u_est.g_use_estimate[32].data_q
    });
    assign stage_data[33] = STAGE_DATA_W'({
      u_demap.g_first[33].data_q, u_demap.g_scale[33].data_q, u_demap.g_z_i[33].data_q,
      u_demap.g_z_q[33].data_q, u_demap.u_est.g_noise_exponent[33].data_q,
      u_demap.u_est.g_pairs[33].data_q, u_demap.u_est.g_signal[33].data_q,
      u_demap.u_est.g_use_estimate[33].data_q
    });
    assign stage_data[34] = STAGE_DATA_W'({
      u_demap.g_first[34].data_q, u_demap.g_scale[34].data_q, u_demap.g_z_i[34].data_q,
      u_demap.g_z_q[34].data_q, u_demap.u_est.g_noise_exponent[34].data_q,
      u_demap.u_est.g_pairs[34].data_q, u_demap.u_est.g_signal[34].data_q,
      u_demap.u_est.g_use_estimate[34].data_q
    });
    assign stage_data[35] = STAGE_DATA_W'({
      u_demap.g_first[35].data_q, u_demap.g_scale[35].data_q, u_demap.g_z_i[35].data_q,
      u_demap.g_z_q[35].data_q, u_demap.u_est.g_noise_exponent[35].data_q,
      u_demap.u_est.g_pairs[35].data_q, u_demap.u_est.g_signal[35].data_q,
      u_demap.u_est.g_use_estimate[35].data_q
    });
    assign stage_data[36] = STAGE_DATA_W'({
      u_demap.g_first[36].data_q, u_demap.g_scale[36].data_q, u_demap.g_z_i[36].data_q,
      u_demap.g_z_q[36].data_q, u_demap.radii_d36, u_demap.u_est.g_noise_exponent[36].data_q,
      u_demap.u_est.g_pairs[36].data_q, u_demap.u_est.g_signal[36].data_q,
      u_demap.u_est.g_use_estimate[36].data_q
    });
    assign stage_data[37] = STAGE_DATA_W'({
      u_demap.g_first[37].data_q, u_demap.g_scale[37].data_q, u_demap.g_z_i[37].data_q,
      u_demap.g_z_q[37].data_q, u_demap.u_est.g_noise_exponent[37].data_q,
      u_demap.u_est.g_pairs[37].data_q, u_demap.u_est.g_signal[37].data_q,
      u_demap.u_est.g_use_estimate[37].data_q
    });
    assign stage_data[38] = STAGE_DATA_W'({
      u_demap.g_first[38].data_q, u_demap.g_scale[38].data_q, u_demap.g_z_i[38].data_q,
      u_demap.g_z_q[38].data_q, u_demap.u_est.g_noise_exponent[38].data_q,
      u_demap.u_est.g_pairs[38].data_q, u_demap.u_est.g_signal[38].data_q,
      u_demap.u_est.g_use_estimate[38].data_q
    });
    assign stage_data[39] = STAGE_DATA_W'({
      u_demap.g_scale[39].data_q, u_demap.g_z_i[39].data_q, u_demap.g_z_q[39].data_q,
      u_demap.u_est.first_d39, u_demap.u_est.g_noise_exponent[39].data_q,
      u_demap.u_est.g_pairs[39].data_q, u_demap.u_est.g_signal[39].data_q,
      u_demap.u_est.g_use_estimate[39].data_q, u_demap.u_est.slot_d39
    });
    assign stage_data[40] = STAGE_DATA_W'({
      u_demap.amplitude_d40, u_demap.g_first[40].data_q, u_demap.g_scale[40].data_q,
      u_demap.g_z_i[40].data_q, u_demap.g_z_q[40].data_q, u_demap.pairs_d40,
      u_demap.u_est.g_amplitude[40].data_q, u_demap.u_est.g_noise_exponent[40].data_q,
      u_demap.u_est.g_pairs[40].data_q, u_demap.u_est.g_signal[40].data_q,
      u_demap.u_est.g_use_estimate[40].data_q
    });
    assign stage_data[41] = STAGE_DATA_W'({
      u_demap.g_first[41].data_q, u_demap.g_scale[41].data_q, u_demap.g_z_i[41].data_q,
      u_demap.g_z_q[41].data_q, u_demap.u_est.g_amplitude[41].data_q,
      u_demap.u_est.g_noise_exponent[41].data_q, u_demap.u_est.g_pairs[41].data_q,
      u_demap.u_est.g_signal[41].data_q, u_demap.u_est.g_use_estimate[41].data_q
    });
    assign stage_data[42] = STAGE_DATA_W'({
      u_demap.g_first[42].data_q, u_demap.g_scale[42].data_q, u_demap.g_z_i[42].data_q,
      u_demap.g_z_q[42].data_q, u_demap.u_est.esn0_product_d42, u_demap.u_est.g_pairs[42].data_q,
      u_demap.u_est.g_use_estimate[42].data_q, u_demap.u_est.gain_product_d42,
      u_demap.u_est.noise_exponent_d42
    });
    assign stage_data[43] = STAGE_DATA_W'({
      u_demap.g_scale[43].data_q, u_demap.g_z_i[43].data_q, u_demap.g_z_q[43].data_q,
      u_demap.u_est.esn0_d43, u_demap.u_est.exponent_d43, u_demap.u_est.first_d43,
      u_demap.u_est.gain_d43, u_demap.u_est.slot_d43, u_demap.u_est.use_estimate_d43
    });
    assign stage_data[44] = STAGE_DATA_W'({
      u_demap.exponent_d44, u_demap.g_scale[44].data_q, u_demap.g_z_i[44].data_q,
      u_demap.g_z_q[44].data_q, u_demap.gain_d44
    });
    assign stage_data[45] = STAGE_DATA_W'({
      u_demap.exponent_d45, u_demap.factor_d45, u_demap.g_z_i[45].data_q, u_demap.g_z_q[45].data_q
    });
    assign stage_data[46] = STAGE_DATA_W'({
      u_demap.exponent_d46, u_demap.factor_d46, u_demap.factor_shift_d46, u_demap.g_z_i[46].data_q,
      u_demap.g_z_q[46].data_q
    });
    assign stage_data[47] = STAGE_DATA_W'({
      u_demap.mantissa_d47, u_demap.round_shift_d47, u_demap.z_i_d47, u_demap.z_q_d47
    });
    assign stage_data[48] = STAGE_DATA_W'({
      u_demap.hard_d48, u_demap.round_shift_d48
    });
    assign stage_data[49] = STAGE_DATA_W'({
      u_demap.hard_d49
    });
    assign stage_data[50] = STAGE_DATA_W'({
      u_demap.hard_d50
    });
    assign stage_data[51] = STAGE_DATA_W'({
      u_demap.hard_q, u_demap.llr_q
    });
  end

  // the cut blocks are functions of their inputs, so equal inputs give equal outputs
  reg [DELAY:1] metric_equal = '0;
  reg [DELAY:1] metric_late_equal = '0;
  reg [DELAY:1] signal_equal = '0;
  reg [DELAY:1] root_equal = '0;
  reg [DELAY:1] recip_equal = '0;

  always @(posedge clk) begin
    metric_equal      <= {metric_equal[DELAY-1:1], g_copy[0].metric_in == g_copy[1].metric_in};
    metric_late_equal <= {metric_late_equal[DELAY-1:1], g_copy[0].metric_late_in == g_copy[1].metric_late_in};
    signal_equal      <= {signal_equal[DELAY-1:1], g_copy[0].signal_in == g_copy[1].signal_in};
    root_equal        <= {root_equal[DELAY-1:1], g_copy[0].signal_root == g_copy[1].signal_root};
    recip_equal       <= {recip_equal[DELAY-1:1], g_copy[0].recip_in == g_copy[1].recip_in};
  end

  wire [LAST:0] both_valid = g_copy[0].stage_valid & g_copy[1].stage_valid;

  reg square_equal = 1'b0;
  reg p4_equal = 1'b0;
  reg mantissa_equal = 1'b0;
  reg radicand_equal = 1'b0;
  reg gain_equal = 1'b0;
  reg factor_equal = 1'b0;
  reg llr_equal = 1'b0;
  wire scale_equal = g_copy[0].scale_in == g_copy[1].scale_in;

  always @(posedge clk) begin
    square_equal   <= g_copy[0].square_in == g_copy[1].square_in;
    p4_equal       <= g_copy[0].p4_in == g_copy[1].p4_in;
    mantissa_equal <= g_copy[0].mantissa_in == g_copy[1].mantissa_in;
    radicand_equal <= g_copy[0].radicand_in == g_copy[1].radicand_in;
    gain_equal     <= g_copy[0].gain_in == g_copy[1].gain_in;
    factor_equal   <= g_copy[0].factor_in == g_copy[1].factor_in;
    llr_equal      <= g_copy[0].llr_in == g_copy[1].llr_in;
  end

  always @* begin
    if (both_valid[1] && square_equal) assume (g_copy[0].square_out == g_copy[1].square_out);
    if (both_valid[4] && p4_equal) assume (g_copy[0].p4_out == g_copy[1].p4_out);
    if (both_valid[4] && mantissa_equal) assume (g_copy[0].mantissa_out == g_copy[1].mantissa_out);
    if (both_valid[6] && radicand_equal) assume (g_copy[0].radicand_out == g_copy[1].radicand_out);
    if (both_valid[1] && scale_equal) assume (g_copy[0].scale_out == g_copy[1].scale_out);
    if (both_valid[RECIP+1] && gain_equal) assume (g_copy[0].gain_out == g_copy[1].gain_out);
    if (both_valid[PZL_DMP_EST_STAGE+1] && factor_equal) assume (g_copy[0].factor_out == g_copy[1].factor_out);
    if (both_valid[METRIC_OUT+1] && llr_equal) assume (g_copy[0].llr_out == g_copy[1].llr_out);
  end

  always @* begin
    if (both_valid[METRIC_OUT] && metric_equal[METRIC_OUT-METRIC_IN] && metric_late_equal[METRIC_OUT-AMP_OUT])
      assume (g_copy[0].metric_out == g_copy[1].metric_out);
    if (both_valid[ROOT] && signal_equal[ROOT-SQRT_IN])
      assume (g_copy[0].signal_root == g_copy[1].signal_root);
    if (both_valid[AMP_ROOT] && root_equal[AMP_ROOT-ROOT])
      assume (g_copy[0].amplitude == g_copy[1].amplitude);
    if (both_valid[RECIP] && recip_equal[RECIP-RECIP_IN])
      assume (g_copy[0].reciprocal == g_copy[1].reciprocal);
  end

  // outputs of carrier a
  wire a_out_0 = g_copy[0].dmp_valid && g_copy[0].dmp_slot == carrier_a;
  wire a_out_1 = g_copy[1].dmp_valid && g_copy[1].dmp_slot == carrier_a;
  wire a_applied_0 = g_copy[0].dmp_applied_valid && g_copy[0].dmp_applied_slot == carrier_a;
  wire a_applied_1 = g_copy[1].dmp_applied_valid && g_copy[1].dmp_applied_slot == carrier_a;
  wire [32:0] a_payload_0 = {
    g_copy[0].dmp_apply, g_copy[0].dmp_llr, g_copy[0].dmp_hard, g_copy[0].dmp_mod, g_copy[0].dmp_tlock,
    g_copy[0].dmp_clock
  };
  wire [32:0] a_payload_1 = {
    g_copy[1].dmp_apply, g_copy[1].dmp_llr, g_copy[1].dmp_hard, g_copy[1].dmp_mod, g_copy[1].dmp_tlock,
    g_copy[1].dmp_clock
  };

  always @* begin
    if (checking) begin
      pzl_formal_iso_dmp_token: assert (a_out_0 == a_out_1);
      if (a_out_0) pzl_formal_iso_dmp_payload: assert (a_payload_0 == a_payload_1);
      pzl_formal_iso_dmp_applied: assert (a_applied_0 == a_applied_1);
      pzl_formal_iso_dmp_esn0: assert (g_copy[0].esn0_row == g_copy[1].esn0_row);
    end
  end

`ifndef SPEC_ONLY
  // relational state: a's tokens, rows and valid bits match in both copies
  reg stages_match;
  reg data_match;
  reg cuts_match;
  reg a_stage_ok;

  always @* begin
    stages_match = 1'b1;
    data_match   = 1'b1;
    cuts_match   = 1'b1;
    a_stage_ok   = 1'b1;
    if ((g_copy[1].valid && g_copy[1].slot == carrier_a) != a_token
        || (a_token && {g_copy[0].first, g_copy[0].apply, g_copy[0].data}
                       != {g_copy[1].first, g_copy[1].apply, g_copy[1].data}))
      stages_match = 1'b0;
    for (int stage = 0; stage <= LAST; stage++) begin
      if (g_copy[0].is_a[stage] != g_copy[1].is_a[stage]) stages_match = 1'b0;
      if (g_copy[0].is_a[stage] && g_copy[0].stage_token[stage] != g_copy[1].stage_token[stage]) stages_match = 1'b0;
      if (g_copy[0].is_a[stage] && g_copy[0].stage_data[stage] != g_copy[1].stage_data[stage]) data_match = 1'b0;
      if (g_copy[0].is_a[stage] && !(a_since == 7'(stage + 1) || 8'(stage + 1) >= 8'(a_since) + 8'(SPACING)))
        a_stage_ok = 1'b0;
      for (int earlier = 0; earlier < stage; earlier++) begin
        if (g_copy[0].is_a[stage] && g_copy[0].is_a[earlier] && stage - earlier < SPACING) a_stage_ok = 1'b0;
      end
    end
    if (a_since == 7'd0 || (a_since <= 7'(LAST + 1) && !g_copy[0].is_a[a_since[5:0]-6'd1])) a_stage_ok = 1'b0;
    if (!a_applied && (g_copy[0].is_a != '0 || a_token || a_pre_valid || a_since != SINCE_MAX)) a_stage_ok = 1'b0;
    if (g_copy[0].is_a[1] && !square_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[4] && !(p4_equal && mantissa_equal)) cuts_match = 1'b0;
    if (g_copy[0].is_a[6] && !radicand_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[RECIP+1] && !gain_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[PZL_DMP_EST_STAGE+1] && !factor_equal) cuts_match = 1'b0;
    if (g_copy[0].is_a[METRIC_OUT+1] && !llr_equal) cuts_match = 1'b0;
    for (int lag = 1; lag <= DELAY; lag++) begin
      if (METRIC_IN + lag <= METRIC_OUT && g_copy[0].is_a[METRIC_IN+lag] && !metric_equal[lag]) cuts_match = 1'b0;
      if (AMP_OUT + lag <= METRIC_OUT && g_copy[0].is_a[AMP_OUT+lag] && !metric_late_equal[lag]) cuts_match = 1'b0;
      if (g_copy[0].is_a[SQRT_IN+lag] && !signal_equal[lag]) cuts_match = 1'b0;
      if (g_copy[0].is_a[ROOT+lag] && !root_equal[lag]) cuts_match = 1'b0;
      if (g_copy[0].is_a[RECIP_IN+lag] && !recip_equal[lag]) cuts_match = 1'b0;
    end
  end

  // a copy that has loaded an owed row holds the locked shadow fields, and
  // its averages were cleared there if the head fields changed
  reg rows_match;

  always @* begin
    rows_match = 1'b1;
    if (g_copy[0].head_owed && g_copy[0].is_a[LAST:1] != '0) rows_match = 1'b0;
    if (g_copy[0].head_owed && !g_copy[1].head_owed
        && !(g_copy[1].head_row == a_head
             && g_copy[1].average_valid == (g_copy[0].average_valid && g_copy[0].head_row == a_head)))
      rows_match = 1'b0;
    if (g_copy[0].radii_owed && !g_copy[1].radii_owed && g_copy[1].radii_row != a_apsk_q[PZL_DMP_RADII_W-1:0])
      rows_match = 1'b0;
    if (g_copy[1].head_owed && g_copy[1].is_a[LAST:1] != '0) rows_match = 1'b0;
    if (g_copy[1].head_owed && !g_copy[0].head_owed
        && !(g_copy[0].head_row == a_head
             && g_copy[0].average_valid == (g_copy[1].average_valid && g_copy[1].head_row == a_head)))
      rows_match = 1'b0;
    if (g_copy[1].radii_owed && !g_copy[0].radii_owed && g_copy[0].radii_row != a_apsk_q[PZL_DMP_RADII_W-1:0])
      rows_match = 1'b0;
    if (a_applied && !g_copy[0].head_owed && !g_copy[1].head_owed && g_copy[0].head_row != g_copy[1].head_row)
      rows_match = 1'b0;
    if (g_copy[0].head_owed == g_copy[1].head_owed && g_copy[0].average_valid != g_copy[1].average_valid)
      rows_match = 1'b0;
    if (g_copy[0].head_owed && g_copy[1].head_owed && g_copy[0].average_valid
        && g_copy[0].head_row != g_copy[1].head_row)
      rows_match = 1'b0;
    if (a_applied && !g_copy[0].radii_owed && !g_copy[1].radii_owed && g_copy[0].radii_row != g_copy[1].radii_row)
      rows_match = 1'b0;
    if ((g_copy[0].average_valid || g_copy[1].average_valid) && g_copy[0].average_row != g_copy[1].average_row)
      rows_match = 1'b0;
    if (g_copy[0].amp_valid != g_copy[1].amp_valid || (g_copy[0].amp_valid && g_copy[0].amp_row != g_copy[1].amp_row))
      rows_match = 1'b0;
    if (g_copy[0].scale_valid != g_copy[1].scale_valid
        || (g_copy[0].scale_valid && g_copy[0].scale_row != g_copy[1].scale_row))
      rows_match = 1'b0;
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_dmp_spacing_state: assert (a_stage_ok);
      pzl_formal_iso_dmp_stage_state: assert (stages_match);
      pzl_formal_iso_dmp_data_state: assert (data_match);
      pzl_formal_iso_dmp_cut_state: assert (cuts_match);
      pzl_formal_iso_dmp_row_state: assert (rows_match);
    end
  end
`endif

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_iso_dmp_average: cover (g_copy[0].is_a[PZL_DMP_AVG_WRITE_STAGE]
                                               && g_copy[0].b_since != g_copy[1].b_since);
      pzl_formal_cover_iso_dmp_drain: cover (g_copy[0].head_owed != g_copy[1].head_owed);
    end
  end
`endif

`ifndef SPEC_ONLY
  // the harness starts from its initial values in the reset cycle
  always @* begin
    pzl_formal_iso_dmp_reset_state: assert (rst_n ? started
                                              : !started && !a_direct_q && a_since == SINCE_MAX && !a_applied
                                                && !a_pre_valid
                                                && !g_copy[0].b_pre_valid && !g_copy[1].b_pre_valid
                                                && !g_copy[0].valid && !g_copy[1].valid
                                                && g_copy[0].b_since == SINCE_MAX && g_copy[1].b_since == SINCE_MAX);
  end
`endif

endmodule
