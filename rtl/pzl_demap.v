module pzl_demap #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            cpr_pre_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] cpr_pre_slot,
    input  wire                            cpr_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] cpr_slot,
    input  wire                            cpr_first,
    input  wire                            cpr_apply,
    input  wire [                    15:0] cpr_i,
    input  wire [                    15:0] cpr_q,
    input  wire                            cpr_tlock,
    input  wire                            cpr_clock,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input  wire [     48*NUM_CARRIERS-1:0] ctx_shadow_apsk,
    input  wire [        NUM_CARRIERS-1:0] ctx_direct_apply,
    // reserved bits of LLR_SCALE and EST are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    31:0] ctx_llr_scale,
    input  wire [                    31:0] ctx_est,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            dmp_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    output wire                            dmp_apply,
    output wire [                    23:0] dmp_llr,
    output wire [                     3:0] dmp_hard,
    output wire [                     1:0] dmp_mod,
    output wire                            dmp_tlock,
    output wire                            dmp_clock,
    output wire                            dmp_applied_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] dmp_applied_slot,
    output wire [     16*NUM_CARRIERS-1:0] dmp_esn0
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam MOD_W = 2;
  localparam EST_W = PZL_EST_M2MIN_LSB + PZL_EST_M2MIN_W;
  localparam TOKEN_W = SLOT_W + MOD_W + 3;
  localparam LLR_BUS_W = PZL_LLR_W * PZL_NUM_LLR;

  localparam [MOD_W-1:0] MOD_RESET = PZL_CFG_RESET[PZL_CFG_MOD_LSB+:MOD_W];

  localparam ROUND_STAGE = PZL_DMP_EST_STAGE + 4;
  localparam CLAMP_STAGE = ROUND_STAGE + 1;
  localparam LLR_STAGE = CLAMP_STAGE + 1;

  localparam signed [PZL_DMP_CLAMP_W-1:0] CLAMP_MAX = {1'b0, {(PZL_DMP_CLAMP_W - 1) {1'b1}}};
  localparam signed [PZL_DMP_CLAMP_W-1:0] CLAMP_MIN = {1'b1, {(PZL_DMP_CLAMP_W - 1) {1'b0}}};
  localparam signed [PZL_DMP_CLAMP_W:0] LLR_MAX = (1 << (PZL_LLR_W - 1)) - 1;
  localparam signed [PZL_DMP_CLAMP_W:0] LLR_MIN = -(1 << (PZL_LLR_W - 1));


  // input token
  reg                  valid_d0;
  reg [    SLOT_W-1:0] slot_d0;
  reg                  first_d0;
  reg                  apply_d0;
  reg                  tlock_d0;
  reg                  clock_d0;
  reg [PZL_DATA_W-1:0] z_i_d0;
  reg [PZL_DATA_W-1:0] z_q_d0;
  reg [     EST_W-1:0] est_cfg_d0;
  reg [PZL_DMP_SCALE_W-1:0] scale_d0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d0 <= 1'b0;
    end else begin
      valid_d0 <= cpr_valid;
    end
  end

  always @(posedge clk) begin
    if (cpr_valid) begin
      slot_d0    <= cpr_slot;
      first_d0   <= cpr_first;
      apply_d0   <= cpr_apply;
      tlock_d0   <= cpr_tlock;
      clock_d0   <= cpr_clock;
      z_i_d0     <= cpr_i;
      z_q_d0     <= cpr_q;
      est_cfg_d0 <= ctx_est[EST_W-1:0];
      scale_d0   <= ctx_llr_scale[PZL_DMP_SCALE_W-1:0];
    end
  end

  // active copy and restart of the averages
  reg  [         MOD_W*NUM_CARRIERS-1:0] mod_active;
  reg  [PZL_DMP_APSK_W*NUM_CARRIERS-1:0] apsk_active;
  reg  [                NUM_CARRIERS-1:0] direct_restart;

  wire [         MOD_W-1:0] shadow_mod_d0 = ctx_shadow_cfg[slot_d0*REG_W+PZL_CFG_MOD_LSB+:MOD_W];
  wire [PZL_DMP_APSK_W-1:0] shadow_apsk_d0 = ctx_shadow_apsk[slot_d0*PZL_DMP_APSK_W+:PZL_DMP_APSK_W];
  wire [         MOD_W-1:0] active_mod_d0 = mod_active[slot_d0*MOD_W+:MOD_W];
  wire [PZL_DMP_APSK_W-1:0] active_apsk_d0 = apsk_active[slot_d0*PZL_DMP_APSK_W+:PZL_DMP_APSK_W];
  wire load_d0 = valid_d0 && apply_d0;
  wire changed_d0 = (shadow_mod_d0 != active_mod_d0) || (shadow_apsk_d0 != active_apsk_d0);
  wire restart_d0 = first_d0 || (load_d0 && changed_d0);
  wire [MOD_W-1:0] mod_d0 = load_d0 ? shadow_mod_d0 : active_mod_d0;
  wire [PZL_DMP_APSK_W-1:0] apsk_d0 = load_d0 ? shadow_apsk_d0 : active_apsk_d0;
  wire [PZL_DMP_CONST_W-1:0] ka_factor_d0 = (mod_d0 == PZL_MOD_16APSK) ? apsk_d0[PZL_DMP_KA_LSB+:PZL_DMP_CONST_W]
                                                                       : PZL_DMP_KA_PSK;

  always @(posedge clk or negedge rst_n) begin : active_block
    integer carrier;
    if (!rst_n) begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        mod_active[carrier*MOD_W+:MOD_W] <= MOD_RESET;
      end
      apsk_active    <= {(PZL_DMP_APSK_W * NUM_CARRIERS) {1'b0}};
      direct_restart <= {NUM_CARRIERS{1'b0}};
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        direct_restart[carrier] <= 1'b0;
        if (ctx_direct_apply[carrier]) begin
          mod_active[carrier*MOD_W+:MOD_W] <= ctx_shadow_cfg[carrier*REG_W+PZL_CFG_MOD_LSB+:MOD_W];
          apsk_active[carrier*PZL_DMP_APSK_W+:PZL_DMP_APSK_W] <=
              ctx_shadow_apsk[carrier*PZL_DMP_APSK_W+:PZL_DMP_APSK_W];
          direct_restart[carrier] <=
              (ctx_shadow_cfg[carrier*REG_W+PZL_CFG_MOD_LSB+:MOD_W] != mod_active[carrier*MOD_W+:MOD_W])
              || (ctx_shadow_apsk[carrier*PZL_DMP_APSK_W+:PZL_DMP_APSK_W]
                  != apsk_active[carrier*PZL_DMP_APSK_W+:PZL_DMP_APSK_W]);
        end else if (load_d0 && (slot_d0 == carrier[SLOT_W-1:0])) begin
          mod_active[carrier*MOD_W+:MOD_W] <= shadow_mod_d0;
          apsk_active[carrier*PZL_DMP_APSK_W+:PZL_DMP_APSK_W] <= shadow_apsk_d0;
        end
      end
    end
  end

  assign dmp_applied_valid = load_d0;
  assign dmp_applied_slot  = slot_d0;

  // estimator
  wire [    PZL_DMP_ROOT_W-1:0] amplitude_d40;
  wire [    PZL_DMP_PAIR_W-1:0] pairs_d40;
  wire [    PZL_DMP_GAIN_W-1:0] gain_d44;
  wire [PZL_DMP_HOLD_EXP_W-1:0] exponent_d44;

  pzl_demap_est #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid_d0      (valid_d0),
      .slot_d0       (slot_d0),
      .first_d0      (first_d0),
      .restart_d0    (restart_d0),
      .z_i_d0        (z_i_d0),
      .z_q_d0        (z_q_d0),
      .est_cfg_d0    (est_cfg_d0),
      .ka_factor_d0  (ka_factor_d0),
      .direct_restart(direct_restart),
      .amplitude_d40 (amplitude_d40),
      .pairs_d40     (pairs_d40),
      .gain_d44      (gain_d44),
      .exponent_d44  (exponent_d44),
      .esn0          (dmp_esn0)
  );

  // modulation constant times LLR_SCALE
  reg  [PZL_DMP_K_W-1:0] constant_d0;

  always @(*) begin
    case (mod_d0)
      PZL_MOD_BPSK: constant_d0 = PZL_DMP_K_BPSK;
      PZL_MOD_QPSK: constant_d0 = PZL_DMP_K_QPSK;
      default:      constant_d0 = PZL_DMP_K_POINT;
    endcase
  end

  // only the bits above 2^14 are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PZL_DMP_KS_W-1:0] scale_product_d1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    scale_product_d1 <= constant_d0 * scale_d0;
  end

  // token through the estimator
  reg [LLR_STAGE:1] valid_pipe;
  reg [TOKEN_W-1:0] token_pipe[1:LLR_STAGE];
  reg [PZL_DATA_W-1:0] z_i_pipe[1:PZL_DMP_EST_STAGE + 3];
  reg [PZL_DATA_W-1:0] z_q_pipe[1:PZL_DMP_EST_STAGE + 3];
  reg [PZL_DMP_GAIN_W-1:0] scale_pipe[2:PZL_DMP_EST_STAGE];
  reg [PZL_DMP_RADII_W-1:0] radii_pipe[1:PZL_DMP_METRIC_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LLR_STAGE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LLR_STAGE-1:1], valid_d0};
    end
  end

  always @(posedge clk) begin : loop_block_1
    integer stage;
    token_pipe[1] <= {slot_d0, mod_d0, apply_d0, tlock_d0, clock_d0};
    z_i_pipe[1]   <= z_i_d0;
    z_q_pipe[1]   <= z_q_d0;
    scale_pipe[2] <= scale_product_d1[PZL_DMP_KS_SHIFT+:PZL_DMP_GAIN_W];
    radii_pipe[1] <= apsk_d0[PZL_DMP_RADII_W-1:0];
    for (stage = 2; stage <= PZL_DMP_METRIC_STAGE; stage = stage + 1) begin
      radii_pipe[stage] <= radii_pipe[stage-1];
    end
    for (stage = 2; stage <= LLR_STAGE; stage = stage + 1) begin
      token_pipe[stage] <= token_pipe[stage-1];
    end
    for (stage = 2; stage <= PZL_DMP_EST_STAGE + 3; stage = stage + 1) begin
      z_i_pipe[stage] <= z_i_pipe[stage-1];
      z_q_pipe[stage] <= z_q_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_DMP_EST_STAGE; stage = stage + 1) begin
      scale_pipe[stage] <= scale_pipe[stage-1];
    end
  end

  // d36 to d46: 8-PSK and 16-APSK metrics
  wire [MOD_W-1:0] mod_d36 = token_pipe[PZL_DMP_METRIC_STAGE][3+:MOD_W];
  wire [PZL_NUM_LLR*PZL_DMP_COEF_W-1:0] point_coef_d47;
  wire [PZL_NUM_LLR-1:0] point_hard_d47;

  pzl_demap_metric u_metric (
      .clk          (clk),
      .mod_d36      (mod_d36),
      .z_i_d36      (z_i_pipe[PZL_DMP_METRIC_STAGE]),
      .z_q_d36      (z_q_pipe[PZL_DMP_METRIC_STAGE]),
      .radii_d36    (radii_pipe[PZL_DMP_METRIC_STAGE]),
      .amplitude_d40(amplitude_d40),
      .pairs_d40    (pairs_d40),
      .coef_d47     (point_coef_d47),
      .hard_d47     (point_hard_d47)
  );

  // d44: total factor
  reg [PZL_DMP_F_W-1:0] factor_d45;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_d45;

  always @(posedge clk) begin
    factor_d45   <= scale_pipe[PZL_DMP_EST_STAGE] * gain_d44;
    exponent_d45 <= exponent_d44;
  end

  // d45: normalization shift of the factor
  function [PZL_DMP_F_SHIFT_W-1:0] excess_bits;
    input [PZL_DMP_F_W-1:0] value;
    integer bit_number;
    /* verilator lint_off UNUSEDSIGNAL */
    integer bit_count;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      excess_bits = {PZL_DMP_F_SHIFT_W{1'b0}};
      for (bit_number = PZL_DMP_FM_W; bit_number < PZL_DMP_F_W; bit_number = bit_number + 1) begin
        if (value[bit_number]) begin
          bit_count = bit_number + 1 - PZL_DMP_FM_W;
          excess_bits = bit_count[PZL_DMP_F_SHIFT_W-1:0];
        end
      end
    end
  endfunction

  reg [PZL_DMP_F_W-1:0] factor_d46;
  reg [PZL_DMP_F_SHIFT_W-1:0] factor_shift_d46;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_d46;

  always @(posedge clk) begin
    factor_d46       <= factor_d45;
    factor_shift_d46 <= excess_bits(factor_d45);
    exponent_d46     <= exponent_d45;
  end

  // d46: mantissa and rounding shift
  localparam SHIFT_SUM_W = 7;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_DMP_F_W-1:0] factor_shifted_d46 = factor_d46 >> factor_shift_d46;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_SUM_W-1:0] round_shift_full_d46 =
      PZL_DMP_ROUND_BASE[SHIFT_SUM_W-1:0] - {2'b00, factor_shift_d46} - {2'b00, exponent_d46};

  reg [PZL_DMP_FM_W-1:0] mantissa_d47;
  reg [SHIFT_SUM_W-1:0]  round_shift_d47;

  always @(posedge clk) begin
    mantissa_d47    <= factor_shifted_d46[PZL_DMP_FM_W-1:0];
    round_shift_d47 <= (round_shift_full_d46 > PZL_DMP_ROUND_MAX) ? PZL_DMP_ROUND_MAX[SHIFT_SUM_W-1:0]
                                                                   : round_shift_full_d46;
  end

  // d47: coefficients and products
  wire signed [PZL_DATA_W-1:0] z_i_d47 = z_i_pipe[PZL_DMP_EST_STAGE+3];
  wire signed [PZL_DATA_W-1:0] z_q_d47 = z_q_pipe[PZL_DMP_EST_STAGE+3];
  wire signed [PZL_DMP_FM_W:0] mantissa_signed_d47 = {1'b0, mantissa_d47};
  wire [MOD_W-1:0] mod_d47 = token_pipe[PZL_DMP_EST_STAGE+3][3+:MOD_W];
  wire axis_d47 = (mod_d47 == PZL_MOD_BPSK) || (mod_d47 == PZL_MOD_QPSK);

  reg signed [PZL_DMP_COEF_W-1:0] coef_d47[0:PZL_NUM_LLR-1];
  reg [PZL_NUM_LLR-1:0] hard_d47;

  always @(*) begin : loop_block_2
    integer bit_index;
    for (bit_index = 0; bit_index < PZL_NUM_LLR; bit_index = bit_index + 1) begin
      coef_d47[bit_index] = point_coef_d47[bit_index*PZL_DMP_COEF_W+:PZL_DMP_COEF_W];
    end
    hard_d47 = point_hard_d47;
    if (axis_d47) begin
      coef_d47[0] = {{(PZL_DMP_COEF_W - PZL_DATA_W) {z_i_d47[PZL_DATA_W-1]}}, z_i_d47};
      coef_d47[1] = {{(PZL_DMP_COEF_W - PZL_DATA_W) {z_q_d47[PZL_DATA_W-1]}}, z_q_d47};
      hard_d47    = {2'b00, z_q_d47[PZL_DATA_W-1], z_i_d47[PZL_DATA_W-1]};
    end
  end

  reg signed [PZL_DMP_LLR_PROD_W-1:0] product_d48[0:PZL_NUM_LLR-1];
  reg [SHIFT_SUM_W-1:0] round_shift_d48;
  reg [PZL_NUM_LLR-1:0] hard_d48;
  reg [PZL_NUM_LLR-1:0] hard_d49;
  reg [PZL_NUM_LLR-1:0] hard_d50;

  always @(posedge clk) begin : loop_block_3
    integer bit_index;
    for (bit_index = 0; bit_index < PZL_NUM_LLR; bit_index = bit_index + 1) begin
      product_d48[bit_index] <= coef_d47[bit_index] * mantissa_signed_d47;
    end
    round_shift_d48 <= round_shift_d47;
    hard_d48        <= hard_d47;
    hard_d49        <= hard_d48;
    hard_d50        <= hard_d49;
  end

  // d48: shift to half LLR steps
  reg signed [PZL_DMP_LLR_WIDE_W-1:0] half_d49[0:PZL_NUM_LLR-1];

  always @(posedge clk) begin : loop_block_4
    integer bit_index;
    for (bit_index = 0; bit_index < PZL_NUM_LLR; bit_index = bit_index + 1) begin
      half_d49[bit_index] <= $signed({product_d48[bit_index], {PZL_DMP_LLR_PRE{1'b0}}}) >>> round_shift_d48;
    end
  end

  // d49: clamp
  function automatic signed [PZL_DMP_CLAMP_W-1:0] clamp;
    input signed [PZL_DMP_LLR_WIDE_W-1:0] value;
    begin
      if (value > $signed({{(PZL_DMP_LLR_WIDE_W - PZL_DMP_CLAMP_W) {1'b0}}, CLAMP_MAX})) begin
        clamp = CLAMP_MAX;
      end else if (value < $signed({{(PZL_DMP_LLR_WIDE_W - PZL_DMP_CLAMP_W) {1'b1}}, CLAMP_MIN})) begin
        clamp = CLAMP_MIN;
      end else begin
        clamp = value[PZL_DMP_CLAMP_W-1:0];
      end
    end
  endfunction

  reg signed [PZL_DMP_CLAMP_W-1:0] half_d50[0:PZL_NUM_LLR-1];

  always @(posedge clk) begin : loop_block_5
    integer bit_index;
    for (bit_index = 0; bit_index < PZL_NUM_LLR; bit_index = bit_index + 1) begin
      half_d50[bit_index] <= clamp(half_d49[bit_index]);
    end
  end

  // d50: round half up and saturate to six bits
  function automatic [PZL_LLR_W-1:0] round_llr;
    input signed [PZL_DMP_CLAMP_W-1:0] half_steps;
    reg signed [PZL_DMP_CLAMP_W:0] incremented;
    reg signed [PZL_DMP_CLAMP_W:0] rounded;
    begin
      incremented = {half_steps[PZL_DMP_CLAMP_W-1], half_steps} + 1'b1;
      rounded = incremented >>> 1;
      if (rounded > LLR_MAX) begin
        round_llr = LLR_MAX[PZL_LLR_W-1:0];
      end else if (rounded < LLR_MIN) begin
        round_llr = LLR_MIN[PZL_LLR_W-1:0];
      end else begin
        round_llr = rounded[PZL_LLR_W-1:0];
      end
    end
  endfunction

  wire [TOKEN_W-1:0] token_d50 = token_pipe[LLR_STAGE];
  wire [MOD_W-1:0] mod_d50 = token_d50[3+:MOD_W];

  reg [LLR_BUS_W-1:0] llr_d50;

  always @(*) begin : loop_block_6
    integer bit_index;
    for (bit_index = 0; bit_index < PZL_NUM_LLR; bit_index = bit_index + 1) begin
      llr_d50[bit_index*PZL_LLR_W+:PZL_LLR_W] = round_llr(half_d50[bit_index]);
    end
  end

  reg [ LLR_BUS_W-1:0] llr_q;
  reg [PZL_BEAT_HARD_W-1:0] hard_q;
  reg [TOKEN_W-1:0] token_q;
  reg valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_pipe[LLR_STAGE];
    end
  end

  always @(posedge clk) begin
    token_q <= token_d50;
    case (mod_d50)
      PZL_MOD_BPSK: begin
        llr_q  <= {{(LLR_BUS_W - PZL_LLR_W) {1'b0}}, llr_d50[PZL_LLR_W-1:0]};
        hard_q <= {{(PZL_BEAT_HARD_W - 1) {1'b0}}, hard_d50[0]};
      end
      PZL_MOD_QPSK: begin
        llr_q  <= {{(LLR_BUS_W - 2 * PZL_LLR_W) {1'b0}}, llr_d50[2*PZL_LLR_W-1:0]};
        hard_q <= {{(PZL_BEAT_HARD_W - 2) {1'b0}}, hard_d50[1:0]};
      end
      PZL_MOD_8PSK: begin
        llr_q  <= {{(LLR_BUS_W - 3 * PZL_LLR_W) {1'b0}}, llr_d50[3*PZL_LLR_W-1:0]};
        hard_q <= {{(PZL_BEAT_HARD_W - 3) {1'b0}}, hard_d50[2:0]};
      end
      default: begin
        llr_q  <= llr_d50;
        hard_q <= hard_d50;
      end
    endcase
  end

  assign dmp_valid = valid_q;
  assign dmp_slot  = token_q[TOKEN_W-1-:SLOT_W];
  assign dmp_mod   = token_q[3+:MOD_W];
  assign dmp_apply = token_q[2];
  assign dmp_tlock = token_q[1];
  assign dmp_clock = token_q[0];
  assign dmp_llr   = llr_q;
  assign dmp_hard  = hard_q;

endmodule
