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

  // one clock gate per stage bank, opened by the token that enters the stage
  reg  [LLR_STAGE:1] valid_pipe;
  wire [LLR_STAGE+1:0] stage_load = {valid_pipe, valid_d0, cpr_valid};
  wire [LLR_STAGE+1:0] stage_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LLR_STAGE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LLR_STAGE-1:1], valid_d0};
    end
  end

  genvar stage;

  generate
    for (stage = 0; stage <= LLR_STAGE + 1; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  always @(posedge stage_clk[0]) begin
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

  // active configuration, MOD and APSK read for d0 and the radii again for d35
  localparam HEAD_W = MOD_W + PZL_DMP_APSK_W;

  wire              head_token_load;
  wire              head_load_valid;
  wire [SLOT_W-1:0] head_load_slot;
  wire [NUM_CARRIERS-1:0] head_owed;

  pzl_cfg_load #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_head_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(ctx_direct_apply),
      .pre_valid       (cpr_valid),
      .pre_slot        (cpr_slot),
      .token_valid     (valid_d0),
      .token_slot      (slot_d0),
      .token_apply     (apply_d0),
      .token_load      (head_token_load),
      .load_valid      (head_load_valid),
      .load_slot       (head_load_slot),
      .owed            (head_owed)
  );

  wire [         MOD_W-1:0] shadow_mod_d0 = ctx_shadow_cfg[head_load_slot*REG_W+PZL_CFG_MOD_LSB+:MOD_W];
  wire [PZL_DMP_APSK_W-1:0] shadow_apsk_d0 = ctx_shadow_apsk[head_load_slot*PZL_DMP_APSK_W+:PZL_DMP_APSK_W];
  wire [        HEAD_W-1:0] shadow_head_d0 = {shadow_mod_d0, shadow_apsk_d0};

  // in a cycle without a token the row of the next slot position is read, so
  // that an owed load there can compare the old fields
  wire head_read = cpr_valid || (|(head_owed | ctx_direct_apply));
  wire [SLOT_W-1:0] head_read_slot = cpr_valid ? cpr_slot : head_load_slot + 1'b1;
  wire [HEAD_W-1:0] head_row_d0;

  pzl_ram_1r1w #(
      .WIDTH(HEAD_W),
      .DEPTH(NUM_CARRIERS)
  ) u_head_ram (
      .clk    (clk),
      .rd_en  (head_read),
      .rd_addr(head_read_slot),
      .rd_data(head_row_d0),
      .wr_en  (head_load_valid),
      .wr_addr(head_load_slot),
      .wr_data(shadow_head_d0)
  );

  // d0: a loading token takes the shadow fields, and a change restarts the averages
  wire [MOD_W-1:0] mod_d0 = head_token_load ? shadow_mod_d0 : head_row_d0[PZL_DMP_APSK_W+:MOD_W];
  wire [PZL_DMP_CONST_W-1:0] apsk_ka_d0 = head_token_load ? shadow_apsk_d0[PZL_DMP_KA_LSB+:PZL_DMP_CONST_W]
                                                          : head_row_d0[PZL_DMP_KA_LSB+:PZL_DMP_CONST_W];
  wire [PZL_DMP_CONST_W-1:0] ka_factor_d0 = (mod_d0 == PZL_MOD_16APSK) ? apsk_ka_d0 : PZL_DMP_KA_PSK;
  wire head_changed_d0 = shadow_head_d0 != head_row_d0;
  wire restart_d0 = first_d0 || (head_token_load && head_changed_d0);

  // an owed row written without a token restarts the carrier's averages there
  wire clear_valid_d0 = head_load_valid && !valid_d0 && head_changed_d0;

  assign dmp_applied_valid = valid_d0 && apply_d0;
  assign dmp_applied_slot  = slot_d0;

  // token through the unit
  wire [TOKEN_W-1:0] token_pipe[0:LLR_STAGE];
  wire first_pipe[0:PZL_DMP_HOLD_STAGE];
  wire [PZL_DATA_W-1:0] z_i_pipe[0:PZL_DMP_EST_STAGE + 3];
  wire [PZL_DATA_W-1:0] z_q_pipe[0:PZL_DMP_EST_STAGE + 3];
  wire [PZL_DMP_GAIN_W-1:0] scale_pipe[1:PZL_DMP_EST_STAGE];

  assign token_pipe[0] = {slot_d0, mod_d0, apply_d0, tlock_d0, clock_d0};
  assign first_pipe[0] = first_d0;
  assign z_i_pipe[0]   = z_i_d0;
  assign z_q_pipe[0]   = z_q_d0;

  generate
    for (stage = 1; stage <= LLR_STAGE; stage = stage + 1) begin : g_token
      reg [TOKEN_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= token_pipe[stage-1];
      end

      assign token_pipe[stage] = data_q;
    end

    for (stage = 1; stage <= PZL_DMP_HOLD_STAGE; stage = stage + 1) begin : g_first
      reg data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= first_pipe[stage-1];
      end

      assign first_pipe[stage] = data_q;
    end

    for (stage = 1; stage <= PZL_DMP_EST_STAGE + 3; stage = stage + 1) begin : g_z_i
      reg [PZL_DATA_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= z_i_pipe[stage-1];
      end

      assign z_i_pipe[stage] = data_q;
    end

    for (stage = 1; stage <= PZL_DMP_EST_STAGE + 3; stage = stage + 1) begin : g_z_q
      reg [PZL_DATA_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= z_q_pipe[stage-1];
      end

      assign z_q_pipe[stage] = data_q;
    end

    for (stage = 2; stage <= PZL_DMP_EST_STAGE; stage = stage + 1) begin : g_scale
      reg [PZL_DMP_GAIN_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= scale_pipe[stage-1];
      end

      assign scale_pipe[stage] = data_q;
    end
  endgenerate

  // averages
  wire [   PZL_DMP_M2_W-1:0] m2_d1;
  wire [   PZL_DMP_M4_W-1:0] m4_d1;
  wire [PZL_DMP_COUNT_W-1:0] count_d1;

  pzl_demap_avg #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_avg (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_valid    (cpr_valid),
      .read_slot     (cpr_slot),
      .valid_d0      (valid_d0),
      .slot_d0       (slot_d0),
      .restart_d0    (restart_d0),
      .z_i_d0        (z_i_d0),
      .z_q_d0        (z_q_d0),
      .shift_d0      (est_cfg_d0[PZL_EST_SHIFT_LSB+:PZL_EST_SHIFT_W]),
      .clear_valid   (clear_valid_d0),
      .clear_slot    (head_load_slot),
      .slot_d10      (token_pipe[PZL_DMP_AVG_WRITE_STAGE][TOKEN_W-1-:SLOT_W]),
      .m2_d1         (m2_d1),
      .m4_d1         (m4_d1),
      .count_d1      (count_d1)
  );

  // scale
  wire [    PZL_DMP_ROOT_W-1:0] amplitude_d40;
  wire [    PZL_DMP_PAIR_W-1:0] pairs_d40;
  wire [    PZL_DMP_GAIN_W-1:0] gain_d44;
  wire [PZL_DMP_HOLD_EXP_W-1:0] exponent_d44;

  pzl_demap_est #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_est (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_d0     (valid_d0),
      .floor_d0     (est_cfg_d0[PZL_EST_FLOOR_LSB+:PZL_EST_FLOOR_W]),
      .m2_min_d0    (est_cfg_d0[PZL_EST_M2MIN_LSB+:PZL_EST_M2MIN_W]),
      .ka_factor_d0 (ka_factor_d0),
      .m2_d1        (m2_d1),
      .m4_d1        (m4_d1),
      .count_d1     (count_d1),
      .slot_d38     (token_pipe[PZL_DMP_AMP_STAGE-1][TOKEN_W-1-:SLOT_W]),
      .first_d39    (first_pipe[PZL_DMP_AMP_STAGE]),
      .slot_d42     (token_pipe[PZL_DMP_HOLD_STAGE-1][TOKEN_W-1-:SLOT_W]),
      .first_d43    (first_pipe[PZL_DMP_HOLD_STAGE]),
      .amplitude_d40(amplitude_d40),
      .pairs_d40    (pairs_d40),
      .gain_d44     (gain_d44),
      .exponent_d44 (exponent_d44),
      .esn0         (dmp_esn0)
  );

  // d0: modulation constant, d1: times LLR_SCALE
  reg [    PZL_DMP_K_W-1:0] constant_d0;
  reg [    PZL_DMP_K_W-1:0] constant_d1;
  reg [PZL_DMP_SCALE_W-1:0] scale_d1;

  always @(*) begin
    case (mod_d0)
      PZL_MOD_BPSK: constant_d0 = PZL_DMP_K_BPSK;
      PZL_MOD_QPSK: constant_d0 = PZL_DMP_K_QPSK;
      default:      constant_d0 = PZL_DMP_K_POINT;
    endcase
  end

  always @(posedge stage_clk[1]) begin
    constant_d1 <= constant_d0;
    scale_d1    <= scale_d0;
  end

  // only the bits above 2^14 are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_DMP_KS_W-1:0] scale_product_d1 = constant_d1 * scale_d1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scale_pipe[1] = scale_product_d1[PZL_DMP_KS_SHIFT+:PZL_DMP_GAIN_W];

  // d35: radii of the token, a loading token takes them from the shadow
  wire [SLOT_W-1:0] slot_d34 = token_pipe[PZL_DMP_RADII_STAGE-1][TOKEN_W-1-:SLOT_W];
  wire [SLOT_W-1:0] slot_d35 = token_pipe[PZL_DMP_RADII_STAGE][TOKEN_W-1-:SLOT_W];
  wire              radii_token_load;
  wire              radii_load_valid;
  wire [SLOT_W-1:0] radii_load_slot;
  // owed rows are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CARRIERS-1:0] radii_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  pzl_cfg_load #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_radii_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(ctx_direct_apply),
      .pre_valid       (valid_pipe[PZL_DMP_RADII_STAGE-1]),
      .pre_slot        (slot_d34),
      .token_valid     (valid_pipe[PZL_DMP_RADII_STAGE]),
      .token_slot      (slot_d35),
      .token_apply     (token_pipe[PZL_DMP_RADII_STAGE][2]),
      .token_load      (radii_token_load),
      .load_valid      (radii_load_valid),
      .load_slot       (radii_load_slot),
      .owed            (radii_owed)
  );

  wire [PZL_DMP_RADII_W-1:0] shadow_radii_d35 = ctx_shadow_apsk[radii_load_slot*PZL_DMP_APSK_W+:PZL_DMP_RADII_W];
  wire [PZL_DMP_RADII_W-1:0] radii_row_d35;

  pzl_ram_1r1w #(
      .WIDTH(PZL_DMP_RADII_W),
      .DEPTH(NUM_CARRIERS)
  ) u_radii_ram (
      .clk    (clk),
      .rd_en  (valid_pipe[PZL_DMP_RADII_STAGE-1]),
      .rd_addr(slot_d34),
      .rd_data(radii_row_d35),
      .wr_en  (radii_load_valid),
      .wr_addr(radii_load_slot),
      .wr_data(shadow_radii_d35)
  );

  reg [PZL_DMP_RADII_W-1:0] radii_d36;

  always @(posedge stage_clk[PZL_DMP_RADII_STAGE+1]) begin
    radii_d36 <= radii_token_load ? shadow_radii_d35 : radii_row_d35;
  end

  // d36 to d46: 8-PSK and 16-APSK metrics
  wire [MOD_W-1:0] mod_d36 = token_pipe[PZL_DMP_METRIC_STAGE][3+:MOD_W];
  wire [PZL_NUM_LLR*PZL_DMP_COEF_W-1:0] point_coef_d47;
  wire [PZL_NUM_LLR-1:0] point_hard_d47;

  pzl_demap_metric u_metric (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_d36    (valid_pipe[PZL_DMP_METRIC_STAGE]),
      .mod_d36      (mod_d36),
      .z_i_d36      (z_i_pipe[PZL_DMP_METRIC_STAGE]),
      .z_q_d36      (z_q_pipe[PZL_DMP_METRIC_STAGE]),
      .radii_d36    (radii_d36),
      .amplitude_d40(amplitude_d40),
      .pairs_d40    (pairs_d40),
      .coef_d47     (point_coef_d47),
      .hard_d47     (point_hard_d47)
  );

  // d44: total factor
  reg [PZL_DMP_F_W-1:0] factor_d45;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_d45;

  always @(posedge stage_clk[PZL_DMP_EST_STAGE+1]) begin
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

  always @(posedge stage_clk[PZL_DMP_EST_STAGE+2]) begin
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

  always @(posedge stage_clk[PZL_DMP_EST_STAGE+3]) begin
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

  always @(posedge stage_clk[ROUND_STAGE]) begin : loop_block_3
    integer bit_index;
    for (bit_index = 0; bit_index < PZL_NUM_LLR; bit_index = bit_index + 1) begin
      product_d48[bit_index] <= coef_d47[bit_index] * mantissa_signed_d47;
    end
    round_shift_d48 <= round_shift_d47;
    hard_d48        <= hard_d47;
  end

  always @(posedge stage_clk[CLAMP_STAGE]) begin
    hard_d49 <= hard_d48;
  end

  always @(posedge stage_clk[LLR_STAGE]) begin
    hard_d50 <= hard_d49;
  end

  // d48: shift to half LLR steps
  reg signed [PZL_DMP_LLR_WIDE_W-1:0] half_d49[0:PZL_NUM_LLR-1];

  always @(posedge stage_clk[CLAMP_STAGE]) begin : loop_block_4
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

  always @(posedge stage_clk[LLR_STAGE]) begin : loop_block_5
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

  always @(posedge stage_clk[LLR_STAGE+1]) begin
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
