module pzl_cpr #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            ted_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ted_slot,
    input  wire                            ted_first,
    input  wire                            ted_apply,
    input  wire [                    15:0] ted_i,
    input  wire [                    15:0] ted_q,
    input  wire                            ted_tlock,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cloop,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cacq,
    input  wire [        NUM_CARRIERS-1:0] ctx_direct_apply,
    // reserved bits of CLOCK are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    31:0] ctx_clock,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            cpr_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] cpr_slot,
    output wire                            cpr_first,
    output wire                            cpr_apply,
    output wire [                    15:0] cpr_i,
    output wire [                    15:0] cpr_q,
    output wire                            cpr_tlock,
    output wire                            cpr_clock,
    output wire                            cpr_applied_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] cpr_applied_slot,
    output wire [        NUM_CARRIERS-1:0] cpr_lock,
    output wire [        NUM_CARRIERS-1:0] cpr_acquiring,
    output wire [     32*NUM_CARRIERS-1:0] cpr_freq
);

  `include "pzl_defs.vh"
  `include "pzl_unit_defaults.vh"
  `include "pzl_cpr_defs.vh"
  `include "pzl_sine_table.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam TOKEN_W = SLOT_W + 3;
  localparam MOD_W = 2;

  localparam [PZL_CPR_GAIN_W-1:0] GAIN_RESET = {
    PZL_CLOOP_RESET[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  localparam [PZL_CPR_CACQ_W-1:0] CACQ_RESET = {
    PZL_CACQ_RESET[PZL_CACQ_DWELL_LSB+:8], PZL_CACQ_RESET[PZL_CACQ_FLL_SHIFT_LSB+:5],
    PZL_CACQ_RESET[PZL_CACQ_FLL_MANT_LSB+:8]
  };
  localparam [MOD_W-1:0] MOD_RESET = PZL_CFG_RESET[PZL_CFG_MOD_LSB+:MOD_W];

  localparam signed [PZL_CPR_METRIC_W-1:0] METRIC_ONE = PZL_CPR_METRIC_ONE;
  localparam signed [PZL_CPR_METRIC_W-1:0] METRIC_MINUS_ONE = -PZL_CPR_METRIC_ONE;

  integer carrier;

  // input token
  reg                             valid_s0;
  reg  [              SLOT_W-1:0] slot_s0;
  reg                             first_s0;
  reg                             apply_s0;
  reg                             tlock_s0;
  reg  [          PZL_DATA_W-1:0] x_i_s0;
  reg  [          PZL_DATA_W-1:0] x_q_s0;
  reg  [       PZL_LOCK_CFG_W-1:0] clock_cfg_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= ted_valid;
    end
  end

  always @(posedge clk) begin
    if (ted_valid) begin
      slot_s0      <= ted_slot;
      first_s0     <= ted_first;
      apply_s0     <= ted_apply;
      tlock_s0     <= ted_tlock;
      x_i_s0       <= ted_i;
      x_q_s0       <= ted_q;
      clock_cfg_s0 <= ctx_clock[PZL_LOCK_CFG_W-1:0];
    end
  end

  // per-carrier state
  reg  [ PZL_CPR_PHASE_W*NUM_CARRIERS-1:0] phase_state;
  reg  [  PZL_CPR_FREQ_W*NUM_CARRIERS-1:0] freq_state;
  reg  [PZL_CPR_METRIC_W*NUM_CARRIERS-1:0] metric_state;
  reg  [                 NUM_CARRIERS-1:0] lock_state;
  reg  [           MOD_W*NUM_CARRIERS-1:0] mod_active;
  reg  [  PZL_CPR_GAIN_W*NUM_CARRIERS-1:0] gain_active;
  // acquisition fields wait for the frequency detector, which is not built
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  PZL_CPR_CACQ_W*NUM_CARRIERS-1:0] cacq_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // shadow fields of the token's carrier, reserved bits dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               REG_W-1:0] shadow_cfg_s0;
  wire [               REG_W-1:0] shadow_cloop_s0;
  wire [               REG_W-1:0] shadow_cacq_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               MOD_W-1:0] shadow_mod_s0;
  wire [      PZL_CPR_GAIN_W-1:0] shadow_gain_s0;
  wire [      PZL_CPR_CACQ_W-1:0] shadow_cacq_fields_s0;
  wire [               MOD_W-1:0] mod_s0;
  wire [      PZL_CPR_GAIN_W-1:0] gain_s0;
  wire                            load_s0;

  assign shadow_cfg_s0 = ctx_shadow_cfg[slot_s0*REG_W+:REG_W];
  assign shadow_cloop_s0 = ctx_shadow_cloop[slot_s0*REG_W+:REG_W];
  assign shadow_cacq_s0 = ctx_shadow_cacq[slot_s0*REG_W+:REG_W];
  assign shadow_mod_s0 = shadow_cfg_s0[PZL_CFG_MOD_LSB+:MOD_W];
  assign shadow_gain_s0 = {
    shadow_cloop_s0[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    shadow_cloop_s0[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    shadow_cloop_s0[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    shadow_cloop_s0[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  assign shadow_cacq_fields_s0 = {
    shadow_cacq_s0[PZL_CACQ_DWELL_LSB+:8],
    shadow_cacq_s0[PZL_CACQ_FLL_SHIFT_LSB+:5],
    shadow_cacq_s0[PZL_CACQ_FLL_MANT_LSB+:8]
  };
  assign load_s0 = valid_s0 && apply_s0;
  assign mod_s0 = load_s0 ? shadow_mod_s0 : mod_active[slot_s0*MOD_W+:MOD_W];
  assign gain_s0 = load_s0 ? shadow_gain_s0 : gain_active[slot_s0*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W];

  // active copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        mod_active[carrier*MOD_W+:MOD_W] <= MOD_RESET;
        gain_active[carrier*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W] <= GAIN_RESET;
        cacq_active[carrier*PZL_CPR_CACQ_W+:PZL_CPR_CACQ_W] <= CACQ_RESET;
      end
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        if (ctx_direct_apply[carrier]) begin
          mod_active[carrier*MOD_W+:MOD_W] <=
              ctx_shadow_cfg[carrier*REG_W+PZL_CFG_MOD_LSB+:MOD_W];
          gain_active[carrier*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W] <= {
            ctx_shadow_cloop[carrier*REG_W+PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
            ctx_shadow_cloop[carrier*REG_W+PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
            ctx_shadow_cloop[carrier*REG_W+PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
            ctx_shadow_cloop[carrier*REG_W+PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
          };
          cacq_active[carrier*PZL_CPR_CACQ_W+:PZL_CPR_CACQ_W] <= {
            ctx_shadow_cacq[carrier*REG_W+PZL_CACQ_DWELL_LSB+:8],
            ctx_shadow_cacq[carrier*REG_W+PZL_CACQ_FLL_SHIFT_LSB+:5],
            ctx_shadow_cacq[carrier*REG_W+PZL_CACQ_FLL_MANT_LSB+:8]
          };
        end else if (load_s0 && (slot_s0 == carrier[SLOT_W-1:0])) begin
          mod_active[carrier*MOD_W+:MOD_W] <= shadow_mod_s0;
          gain_active[carrier*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W] <= shadow_gain_s0;
          cacq_active[carrier*PZL_CPR_CACQ_W+:PZL_CPR_CACQ_W] <= shadow_cacq_fields_s0;
        end
      end
    end
  end

  assign cpr_applied_valid = load_s0;
  assign cpr_applied_slot  = slot_s0;

  // state read, first starts from zero
  reg                                    valid_s1;
  reg  [                  TOKEN_W-1:0] token_s1;
  reg  [          PZL_CPR_PHASE_W-1:0] phase_s1;
  reg  [           PZL_CPR_FREQ_W-1:0] freq_s1;
  reg  signed [  PZL_CPR_METRIC_W-1:0] metric_s1;
  reg                                    lock_s1;
  reg  [                    MOD_W-1:0] mod_s1;
  reg  [           PZL_CPR_GAIN_W-1:0] gain_s1;
  reg  [              PZL_LOCK_CFG_W-1:0] clock_cfg_s1;
  reg  [               PZL_DATA_W-1:0] x_i_s1;
  reg  [               PZL_DATA_W-1:0] x_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always @(posedge clk) begin
    if (valid_s0) begin
      token_s1     <= {slot_s0, first_s0, apply_s0, tlock_s0};
      phase_s1     <= first_s0 ? {PZL_CPR_PHASE_W{1'b0}} : phase_state[slot_s0*PZL_CPR_PHASE_W+:PZL_CPR_PHASE_W];
      freq_s1      <= first_s0 ? {PZL_CPR_FREQ_W{1'b0}} : freq_state[slot_s0*PZL_CPR_FREQ_W+:PZL_CPR_FREQ_W];
      metric_s1    <= first_s0 ? {PZL_CPR_METRIC_W{1'b0}} : metric_state[slot_s0*PZL_CPR_METRIC_W+:PZL_CPR_METRIC_W];
      lock_s1      <= first_s0 ? 1'b0 : lock_state[slot_s0];
      mod_s1       <= mod_s0;
      gain_s1      <= gain_s0;
      clock_cfg_s1 <= clock_cfg_s0;
      x_i_s1       <= x_i_s0;
      x_q_s1       <= x_q_s0;
    end
  end

  // pipeline valid and pass-through token fields
  reg  [PZL_CPR_OUT_STAGE:2] valid_pipe;
  reg  [TOKEN_W-1:0] token_pipe[2:PZL_CPR_OUT_STAGE];
  reg  [  MOD_W-1:0] mod_pipe  [2:PZL_CPR_OUT_STAGE-3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(PZL_CPR_OUT_STAGE - 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[PZL_CPR_OUT_STAGE-1:2], valid_s1};
    end
  end

  always @(posedge clk) begin : stage_shift_1
    integer stage;
    token_pipe[2] <= token_s1;
    mod_pipe[2]   <= mod_s1;
    for (stage = 3; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin
      token_pipe[stage] <= token_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_OUT_STAGE - 3; stage = stage + 1) begin
      mod_pipe[stage] <= mod_pipe[stage-1];
    end
  end

  // loop state and configuration carried to the update
  reg  [PZL_CPR_PHASE_W-1:0] phase_pipe[2:PZL_CPR_WRITE_STAGE-1];
  reg  [ PZL_CPR_FREQ_W-1:0] freq_pipe [2:PZL_CPR_WRITE_STAGE-1];
  reg                        lock_pipe [2:PZL_CPR_WRITE_STAGE];
  reg  [PZL_CPR_GAIN_W-1:0]  gain_pipe [2:PZL_CPR_WRITE_STAGE-2];
  reg  [ 2*PZL_LOCK_FIELD_W-1:0] threshold_pipe[2:PZL_CPR_WRITE_STAGE];

  always @(posedge clk) begin : stage_shift_2
    integer stage;
    phase_pipe[2]     <= phase_s1;
    freq_pipe[2]      <= freq_s1;
    lock_pipe[2]      <= lock_s1;
    gain_pipe[2]      <= gain_s1;
    threshold_pipe[2] <= clock_cfg_s1[PZL_LOCK_ON_LSB+:2*PZL_LOCK_FIELD_W];
    for (stage = 3; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin
      lock_pipe[stage]      <= lock_pipe[stage-1];
      threshold_pipe[stage] <= threshold_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin
      phase_pipe[stage] <= phase_pipe[stage-1];
      freq_pipe[stage]  <= freq_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_WRITE_STAGE - 2; stage = stage + 1) begin
      gain_pipe[stage] <= gain_pipe[stage-1];
    end
  end

  // s1: table lookup
  wire [                     1:0] quadrant_s1;
  wire [    PZL_SINE_INDEX_W-1:0] offset_s1;
  wire [    PZL_SINE_INDEX_W-1:0] sine_index_s1;
  wire [      PZL_LOCK_AVG_W-1:0] average_shift_s1;
  reg  [    PZL_SINE_VALUE_W-1:0] sine_magnitude_s2;
  reg  [    PZL_SINE_VALUE_W-1:0] cosine_magnitude_s2;
  reg                             sine_negative_s2;
  reg                             cosine_negative_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_decay_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_plus_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_minus_s2;
  reg  [          PZL_DATA_W-1:0] x_i_s2;
  reg  [          PZL_DATA_W-1:0] x_q_s2;

  assign quadrant_s1 = phase_s1[PZL_CPR_PHASE_W-1-:2];
  assign offset_s1 = phase_s1[PZL_CPR_INDEX_MSB-:PZL_SINE_INDEX_W];
  assign sine_index_s1 = quadrant_s1[0] ? ~offset_s1 : offset_s1;
  assign average_shift_s1 = clock_cfg_s1[PZL_LOCK_AVG_LSB+:PZL_LOCK_AVG_W];

  always @(posedge clk) begin
    sine_magnitude_s2   <= pzl_sine_value(sine_index_s1);
    cosine_magnitude_s2 <= pzl_sine_value(~sine_index_s1);
    sine_negative_s2    <= quadrant_s1[1];
    cosine_negative_s2  <= quadrant_s1[1] ^ quadrant_s1[0];
    metric_s2           <= metric_s1;
    metric_decay_s2     <= metric_s1 >>> average_shift_s1;
    vote_plus_s2        <= METRIC_ONE >>> average_shift_s1;
    vote_minus_s2       <= METRIC_MINUS_ONE >>> average_shift_s1;
    x_i_s2              <= x_i_s1;
    x_q_s2              <= x_q_s1;
  end

  // s2: signed sine and cosine
  reg  signed [  PZL_CPR_TRIG_W-1:0] sine_s3;
  reg  signed [  PZL_CPR_TRIG_W-1:0] cosine_s3;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_kept_s3;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_plus_s3;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_minus_s3;
  reg  signed [      PZL_DATA_W-1:0] x_i_s3;
  reg  signed [      PZL_DATA_W-1:0] x_q_s3;

  always @(posedge clk) begin
    sine_s3        <= sine_negative_s2 ? -$signed({1'b0, sine_magnitude_s2}) : $signed({1'b0, sine_magnitude_s2});
    cosine_s3      <= cosine_negative_s2 ? -$signed({1'b0, cosine_magnitude_s2}) : $signed({1'b0, cosine_magnitude_s2});
    metric_kept_s3 <= metric_s2 - metric_decay_s2;
    vote_plus_s3   <= vote_plus_s2;
    vote_minus_s3  <= vote_minus_s2;
    x_i_s3         <= x_i_s2;
    x_q_s3         <= x_q_s2;
  end

  // s3: products
  reg  signed [  PZL_CPR_PROD_W-1:0] product_i_cos_s4;
  reg  signed [  PZL_CPR_PROD_W-1:0] product_q_sin_s4;
  reg  signed [  PZL_CPR_PROD_W-1:0] product_q_cos_s4;
  reg  signed [  PZL_CPR_PROD_W-1:0] product_i_sin_s4;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_kept_pipe [4:PZL_CPR_WRITE_STAGE-1];
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_plus_pipe   [4:PZL_CPR_WRITE_STAGE-1];
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_minus_pipe  [4:PZL_CPR_WRITE_STAGE-1];

  always @(posedge clk) begin : stage_shift_3
    integer stage;
    product_i_cos_s4    <= x_i_s3 * cosine_s3;
    product_q_sin_s4    <= x_q_s3 * sine_s3;
    product_q_cos_s4    <= x_q_s3 * cosine_s3;
    product_i_sin_s4    <= x_i_s3 * sine_s3;
    metric_kept_pipe[4] <= metric_kept_s3;
    vote_plus_pipe[4]   <= vote_plus_s3;
    vote_minus_pipe[4]  <= vote_minus_s3;
    for (stage = 5; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin
      metric_kept_pipe[stage] <= metric_kept_pipe[stage-1];
      vote_plus_pipe[stage]   <= vote_plus_pipe[stage-1];
      vote_minus_pipe[stage]  <= vote_minus_pipe[stage-1];
    end
  end

  // s4: sums
  reg signed [PZL_CPR_PROD_W-1:0] sum_i_s5;
  reg signed [PZL_CPR_PROD_W-1:0] sum_q_s5;

  always @(posedge clk) begin
    sum_i_s5 <= product_i_cos_s4 + product_q_sin_s4;
    sum_q_s5 <= product_q_cos_s4 - product_i_sin_s4;
  end

  // s5: round and saturate
  function [PZL_DATA_W-1:0] round_saturate;
    input signed [PZL_CPR_PROD_W-1:0] sum;
    reg signed [PZL_CPR_HALF_W-1:0] half_steps;
    reg signed [PZL_CPR_HALF_W-1:0] rounded;
    begin
      half_steps = {sum[PZL_CPR_PROD_W-1], sum[PZL_CPR_PROD_W-1:PZL_CPR_ROUND_SHIFT-1]};
      rounded = (half_steps + 1) >>> 1;
      if (rounded > $signed({{(PZL_CPR_HALF_W - PZL_DATA_W + 1) {1'b0}}, {(PZL_DATA_W - 1) {1'b1}}})) begin
        round_saturate = {1'b0, {(PZL_DATA_W - 1) {1'b1}}};
      end else if (rounded < $signed({{(PZL_CPR_HALF_W - PZL_DATA_W + 1) {1'b1}}, {(PZL_DATA_W - 1) {1'b0}}})) begin
        round_saturate = {1'b1, {(PZL_DATA_W - 1) {1'b0}}};
      end else begin
        round_saturate = rounded[PZL_DATA_W-1:0];
      end
    end
  endfunction

  reg signed [PZL_DATA_W-1:0] z_i_s6;
  reg signed [PZL_DATA_W-1:0] z_q_s6;

  always @(posedge clk) begin
    z_i_s6 <= round_saturate(sum_i_s5);
    z_q_s6 <= round_saturate(sum_q_s5);
  end

  // s6: magnitudes and cross terms
  reg  signed [PZL_CPR_ABS_W-1:0] abs_i_s7;
  reg  signed [PZL_CPR_ABS_W-1:0] abs_q_s7;
  reg  signed [PZL_CPR_ABS_W-1:0] cross_i_s7;
  reg  signed [PZL_CPR_ABS_W-1:0] cross_q_s7;
  reg  [PZL_DATA_W-1:0] z_i_pipe[7:PZL_CPR_OUT_STAGE];
  reg  [PZL_DATA_W-1:0] z_q_pipe[7:PZL_CPR_OUT_STAGE];

  wire signed [PZL_CPR_ABS_W-1:0] z_i_wide_s6 = {z_i_s6[PZL_DATA_W-1], z_i_s6};
  wire signed [PZL_CPR_ABS_W-1:0] z_q_wide_s6 = {z_q_s6[PZL_DATA_W-1], z_q_s6};

  always @(posedge clk) begin : stage_shift_4
    integer stage;
    abs_i_s7    <= z_i_s6[PZL_DATA_W-1] ? -z_i_wide_s6 : z_i_wide_s6;
    abs_q_s7    <= z_q_s6[PZL_DATA_W-1] ? -z_q_wide_s6 : z_q_wide_s6;
    cross_i_s7  <= z_i_s6[PZL_DATA_W-1] ? -z_q_wide_s6 : z_q_wide_s6;
    cross_q_s7  <= z_q_s6[PZL_DATA_W-1] ? -z_i_wide_s6 : z_i_wide_s6;
    z_i_pipe[7] <= z_i_s6;
    z_q_pipe[7] <= z_q_s6;
    for (stage = 8; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin
      z_i_pipe[stage] <= z_i_pipe[stage-1];
      z_q_pipe[stage] <= z_q_pipe[stage-1];
    end
  end

  // s7: detector and vote window
  wire [MOD_W-1:0] mod_s7 = mod_pipe[7];
  wire             i_dominant_s7 = abs_i_s7 >= abs_q_s7;
  reg  signed [PZL_CPR_ERR_W-1:0] error_s8;
  reg  [PZL_CPR_ABS_W-1:0] abs_max_s8;
  reg  [PZL_CPR_ABS_W-1:0] abs_min_s8;
  reg                      i_dominant_s8;

  always @(posedge clk) begin
    case (mod_s7)
      PZL_MOD_QPSK: error_s8 <= {cross_i_s7[PZL_CPR_ABS_W-1], cross_i_s7} - {cross_q_s7[PZL_CPR_ABS_W-1], cross_q_s7};
      PZL_MOD_BPSK: error_s8 <= {cross_i_s7[PZL_CPR_ABS_W-1], cross_i_s7};
      default:      error_s8 <= {PZL_CPR_ERR_W{1'b0}};
    endcase
    abs_max_s8    <= i_dominant_s7 ? abs_i_s7 : abs_q_s7;
    abs_min_s8    <= i_dominant_s7 ? abs_q_s7 : abs_i_s7;
    i_dominant_s8 <= i_dominant_s7;
  end

  // s8: gain products
  wire [PZL_GAIN_MANT_W-1:0] kp_mant_s8 = gain_pipe[8][0+:PZL_GAIN_MANT_W];
  wire [PZL_GAIN_MANT_W-1:0] ki_mant_s8 = gain_pipe[8][PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_MANT_W];
  reg  signed [PZL_CPR_TERM_W-1:0] kp_product_s9;
  reg  signed [PZL_CPR_TERM_W-1:0] ki_product_s9;
  reg  [PZL_CPR_WINDOW_W-1:0] window_max_s9;
  reg  [PZL_CPR_WINDOW_W-1:0] window_min_s9;
  reg                         i_dominant_s9;

  always @(posedge clk) begin
    kp_product_s9 <= error_s8 * $signed({1'b0, kp_mant_s8});
    ki_product_s9 <= error_s8 * $signed({1'b0, ki_mant_s8});
    window_max_s9 <= abs_max_s8 * PZL_CPR_WINDOW_MAX_MULT;
    window_min_s9 <= {abs_min_s8, {PZL_CPR_WINDOW_MIN_SHIFT{1'b0}}};
    i_dominant_s9 <= i_dominant_s8;
  end

  // s9: gain shifts and vote
  wire [PZL_GAIN_SHIFT_W-1:0] kp_shift_s9 = gain_pipe[9][PZL_GAIN_MANT_W+:PZL_GAIN_SHIFT_W];
  wire [PZL_GAIN_SHIFT_W-1:0] ki_shift_s9 = gain_pipe[9][2*PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_SHIFT_W];
  wire signed [PZL_CPR_WIDE_W-1:0] kp_wide_s9 = {kp_product_s9, {PZL_CPR_GAIN_OFFSET{1'b0}}};
  wire signed [PZL_CPR_WIDE_W-1:0] ki_wide_s9 = {ki_product_s9, {PZL_CPR_GAIN_OFFSET{1'b0}}};
  // loop terms wrap modulo 2^32 like phase and frequency
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_CPR_WIDE_W-1:0] kp_shifted_s9 = kp_wide_s9 >>> kp_shift_s9;
  wire signed [PZL_CPR_WIDE_W-1:0] ki_shifted_s9 = ki_wide_s9 >>> ki_shift_s9;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MOD_W-1:0] mod_s9 = mod_pipe[9];
  reg  [PZL_CPR_PHASE_W-1:0] kp_term_s10;
  reg  [PZL_CPR_FREQ_W-1:0]  ki_term_s10;
  reg                        vote_s10;

  always @(posedge clk) begin
    kp_term_s10 <= kp_shifted_s9[PZL_CPR_PHASE_W-1:0];
    ki_term_s10 <= ki_shifted_s9[PZL_CPR_FREQ_W-1:0];
    case (mod_s9)
      PZL_MOD_QPSK: vote_s10 <= window_min_s9 >= window_max_s9;
      PZL_MOD_BPSK: vote_s10 <= i_dominant_s9;
      default:      vote_s10 <= 1'b0;
    endcase
  end

  // s10: integrator, proportional path, metric
  reg  [ PZL_CPR_FREQ_W-1:0] freq_next_s11;
  reg  [PZL_CPR_PHASE_W-1:0] phase_partial_s11;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_next_s11;

  always @(posedge clk) begin
    freq_next_s11     <= freq_pipe[10] + ki_term_s10;
    phase_partial_s11 <= phase_pipe[10] + kp_term_s10;
    metric_next_s11   <= metric_kept_pipe[10] + (vote_s10 ? vote_plus_pipe[10] : vote_minus_pipe[10]);
  end

  // s11: phase and lock update, write back
  wire [          SLOT_W-1:0] slot_s11 = token_pipe[11][TOKEN_W-1-:SLOT_W];
  wire [2*PZL_LOCK_FIELD_W-1:0] threshold_s11 = threshold_pipe[11];
  wire signed [PZL_CPR_METRIC_W-1:0] lock_on_level_s11 = {
    2'b00, threshold_s11[PZL_LOCK_ON_LSB+:PZL_LOCK_FIELD_W], {PZL_CPR_LOCK_SHIFT{1'b0}}
  };
  wire signed [PZL_CPR_METRIC_W-1:0] lock_off_level_s11 = {
    2'b00, threshold_s11[PZL_LOCK_OFF_LSB+:PZL_LOCK_FIELD_W], {PZL_CPR_LOCK_SHIFT{1'b0}}
  };
  wire [PZL_CPR_PHASE_W-1:0] phase_next_s11 = phase_partial_s11 + freq_next_s11;
  wire lock_next_s11 = lock_pipe[11] ? (metric_next_s11 >= lock_off_level_s11) : (metric_next_s11 >= lock_on_level_s11);
  wire write_s11 = valid_pipe[11];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_state  <= {(PZL_CPR_PHASE_W * NUM_CARRIERS) {1'b0}};
      freq_state   <= {(PZL_CPR_FREQ_W * NUM_CARRIERS) {1'b0}};
      metric_state <= {(PZL_CPR_METRIC_W * NUM_CARRIERS) {1'b0}};
      lock_state   <= {NUM_CARRIERS{1'b0}};
    end else if (write_s11) begin
      phase_state[slot_s11*PZL_CPR_PHASE_W+:PZL_CPR_PHASE_W]    <= phase_next_s11;
      freq_state[slot_s11*PZL_CPR_FREQ_W+:PZL_CPR_FREQ_W]       <= freq_next_s11;
      metric_state[slot_s11*PZL_CPR_METRIC_W+:PZL_CPR_METRIC_W] <= metric_next_s11;
      lock_state[slot_s11]                                       <= lock_next_s11;
    end
  end

  // output token
  reg clock_s12;

  always @(posedge clk) begin
    clock_s12 <= lock_next_s11;
  end

  wire [TOKEN_W-1:0] token_s12 = token_pipe[PZL_CPR_OUT_STAGE];

  assign cpr_valid     = valid_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_slot      = token_s12[TOKEN_W-1-:SLOT_W];
  assign cpr_first     = token_s12[2];
  assign cpr_apply     = token_s12[1];
  assign cpr_tlock     = token_s12[0];
  assign cpr_clock     = clock_s12;
  assign cpr_i         = z_i_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_q         = z_q_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_lock      = lock_state;
  assign cpr_acquiring = {NUM_CARRIERS{1'b0}};
  assign cpr_freq      = freq_state;

endmodule
