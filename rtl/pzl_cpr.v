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
  localparam POINT_SEL_W = 3;
  localparam PRODUCT_W = PZL_CPR_POINT_PROD_W;

  // point magnitude selects
  localparam [POINT_SEL_W-1:0] POINT_ZERO = 3'd0;
  localparam [POINT_SEL_W-1:0] POINT_ONE = 3'd1;
  localparam [POINT_SEL_W-1:0] POINT_COS45 = 3'd2;
  localparam [POINT_SEL_W-1:0] POINT_COS15 = 3'd3;
  localparam [POINT_SEL_W-1:0] POINT_SIN15 = 3'd4;

  localparam [PZL_CPR_GAIN_W-1:0] GAIN_RESET = {
    PZL_CLOOP_RESET[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  localparam [PZL_CPR_CACQ_W-1:0] CACQ_RESET = {
    PZL_CACQ_RESET[PZL_CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W],
    PZL_CACQ_RESET[PZL_CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W],
    PZL_CACQ_RESET[PZL_CACQ_FLL_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CACQ_RESET[PZL_CACQ_FLL_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  localparam [MOD_W-1:0] MOD_RESET = PZL_CFG_RESET[PZL_CFG_MOD_LSB+:MOD_W];

  localparam signed [PZL_CPR_METRIC_W-1:0] METRIC_ONE = PZL_CPR_METRIC_ONE;
  localparam signed [PZL_CPR_METRIC_W-1:0] METRIC_MINUS_ONE = -PZL_CPR_METRIC_ONE;

  // packed acquisition fields
  localparam CACQ_SHIFT_LSB = PZL_GAIN_MANT_W;
  localparam CACQ_DWELL_LSB = PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W;
  localparam CACQ_LOSS_LSB = CACQ_DWELL_LSB + PZL_CPR_INTERVAL_W;

  // reserved bits of CACQ and CLOOP are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function [PZL_CPR_CACQ_W-1:0] cacq_fields;
    input [REG_W-1:0] value;
    begin
      cacq_fields = {
        value[PZL_CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W],
        value[PZL_CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W],
        value[PZL_CACQ_FLL_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        value[PZL_CACQ_FLL_MANT_LSB+:PZL_GAIN_MANT_W]
      };
    end
  endfunction

  function [PZL_CPR_GAIN_W-1:0] gain_fields;
    input [REG_W-1:0] value;
    begin
      gain_fields = {
        value[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        value[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
        value[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        value[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  integer carrier;

  // input token
  reg                      valid_s0;
  reg [        SLOT_W-1:0] slot_s0;
  reg                      first_s0;
  reg                      apply_s0;
  reg                      tlock_s0;
  reg [    PZL_DATA_W-1:0] x_i_s0;
  reg [    PZL_DATA_W-1:0] x_q_s0;
  reg [PZL_LOCK_CFG_W-1:0] clock_cfg_s0;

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
  reg [ PZL_CPR_PHASE_W*NUM_CARRIERS-1:0] phase_state;
  reg [  PZL_CPR_FREQ_W*NUM_CARRIERS-1:0] freq_state;
  reg [PZL_CPR_METRIC_W*NUM_CARRIERS-1:0] metric_state;
  reg [                 NUM_CARRIERS-1:0] lock_state;
  reg [                 NUM_CARRIERS-1:0] acq_state;
  reg [ PZL_CPR_COUNT_W*NUM_CARRIERS-1:0] count_state;
  reg [   PZL_CPR_ERR_W*NUM_CARRIERS-1:0] prev_i_state;
  reg [   PZL_CPR_ERR_W*NUM_CARRIERS-1:0] prev_q_state;
  reg [    PZL_CPR_FD_W*NUM_CARRIERS-1:0] fd_state;
  reg [           MOD_W*NUM_CARRIERS-1:0] mod_active;
  reg [  PZL_CPR_GAIN_W*NUM_CARRIERS-1:0] gain_active;
  reg [  PZL_CPR_CACQ_W*NUM_CARRIERS-1:0] cacq_active;

  // shadow fields of the token's carrier, reserved bits dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         REG_W-1:0] shadow_cfg_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         MOD_W-1:0] shadow_mod_s0;
  wire [PZL_CPR_GAIN_W-1:0] shadow_gain_s0;
  wire [PZL_CPR_CACQ_W-1:0] shadow_cacq_s0;
  wire [         MOD_W-1:0] mod_s0;
  wire [PZL_CPR_GAIN_W-1:0] gain_s0;
  wire [PZL_CPR_CACQ_W-1:0] cacq_s0;
  wire                      load_s0;

  assign shadow_cfg_s0 = ctx_shadow_cfg[slot_s0*REG_W+:REG_W];
  assign shadow_mod_s0 = shadow_cfg_s0[PZL_CFG_MOD_LSB+:MOD_W];
  assign shadow_gain_s0 = gain_fields(ctx_shadow_cloop[slot_s0*REG_W+:REG_W]);
  assign shadow_cacq_s0 = cacq_fields(ctx_shadow_cacq[slot_s0*REG_W+:REG_W]);
  assign load_s0 = valid_s0 && apply_s0;
  assign mod_s0 = load_s0 ? shadow_mod_s0 : mod_active[slot_s0*MOD_W+:MOD_W];
  assign gain_s0 = load_s0 ? shadow_gain_s0 : gain_active[slot_s0*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W];
  assign cacq_s0 = load_s0 ? shadow_cacq_s0 : cacq_active[slot_s0*PZL_CPR_CACQ_W+:PZL_CPR_CACQ_W];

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
          gain_active[carrier*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W] <=
              gain_fields(ctx_shadow_cloop[carrier*REG_W+:REG_W]);
          cacq_active[carrier*PZL_CPR_CACQ_W+:PZL_CPR_CACQ_W] <=
              cacq_fields(ctx_shadow_cacq[carrier*REG_W+:REG_W]);
        end else if (load_s0 && (slot_s0 == carrier[SLOT_W-1:0])) begin
          mod_active[carrier*MOD_W+:MOD_W] <= shadow_mod_s0;
          gain_active[carrier*PZL_CPR_GAIN_W+:PZL_CPR_GAIN_W] <= shadow_gain_s0;
          cacq_active[carrier*PZL_CPR_CACQ_W+:PZL_CPR_CACQ_W] <= shadow_cacq_s0;
        end
      end
    end
  end

  assign cpr_applied_valid = load_s0;
  assign cpr_applied_slot  = slot_s0;

  // state read, first starts from the initial state
  reg                               valid_s1;
  reg        [       TOKEN_W-1:0] token_s1;
  reg        [PZL_CPR_PHASE_W-1:0] phase_s1;
  reg        [ PZL_CPR_FREQ_W-1:0] freq_s1;
  reg signed [PZL_CPR_METRIC_W-1:0] metric_s1;
  reg                               lock_s1;
  reg                               acq_s1;
  reg        [PZL_CPR_COUNT_W-1:0] count_s1;
  reg        [  PZL_CPR_ERR_W-1:0] prev_i_s1;
  reg        [  PZL_CPR_ERR_W-1:0] prev_q_s1;
  reg signed [   PZL_CPR_FD_W-1:0] fd_s1;
  reg        [          MOD_W-1:0] mod_s1;
  reg        [ PZL_CPR_GAIN_W-1:0] gain_s1;
  reg        [ PZL_CPR_CACQ_W-1:0] cacq_s1;
  reg        [ PZL_LOCK_CFG_W-1:0] clock_cfg_s1;
  reg        [     PZL_DATA_W-1:0] x_i_s1;
  reg        [     PZL_DATA_W-1:0] x_q_s1;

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
      acq_s1       <= first_s0 ? 1'b1 : acq_state[slot_s0];
      count_s1     <= first_s0 ? {PZL_CPR_COUNT_W{1'b0}} : count_state[slot_s0*PZL_CPR_COUNT_W+:PZL_CPR_COUNT_W];
      prev_i_s1    <= first_s0 ? {PZL_CPR_ERR_W{1'b0}} : prev_i_state[slot_s0*PZL_CPR_ERR_W+:PZL_CPR_ERR_W];
      prev_q_s1    <= first_s0 ? {PZL_CPR_ERR_W{1'b0}} : prev_q_state[slot_s0*PZL_CPR_ERR_W+:PZL_CPR_ERR_W];
      fd_s1        <= first_s0 ? {PZL_CPR_FD_W{1'b0}} : fd_state[slot_s0*PZL_CPR_FD_W+:PZL_CPR_FD_W];
      mod_s1       <= mod_s0;
      gain_s1      <= gain_s0;
      cacq_s1      <= cacq_s0;
      clock_cfg_s1 <= clock_cfg_s0;
      x_i_s1       <= x_i_s0;
      x_q_s1       <= x_q_s0;
    end
  end

  // pipeline valid and carried fields
  reg [PZL_CPR_WRITE_STAGE:2] valid_pipe;
  reg [TOKEN_W-1:0] token_pipe[2:PZL_CPR_WRITE_STAGE];
  reg [MOD_W-1:0] mod_pipe[2:PZL_CPR_DECIDE_STAGE];
  reg [PZL_CPR_PHASE_W-1:0] phase_pipe[2:PZL_CPR_WRITE_STAGE-1];
  reg [PZL_CPR_FREQ_W-1:0] freq_pipe[2:3];
  reg lock_pipe[2:PZL_CPR_LOCK_STAGE];
  reg acq_pipe[2:PZL_CPR_WRITE_STAGE-1];
  reg [PZL_CPR_COUNT_W-1:0] count_pipe[2:PZL_CPR_OUT_STAGE];
  reg [PZL_CPR_ERR_W-1:0] prev_i_pipe[2:PZL_CPR_LOCK_STAGE];
  reg [PZL_CPR_ERR_W-1:0] prev_q_pipe[2:PZL_CPR_LOCK_STAGE];
  reg [PZL_CPR_GAIN_W-1:0] gain_pipe[2:PZL_CPR_OUT_STAGE];
  reg [PZL_CPR_CACQ_W-1:0] cacq_pipe[2:PZL_CPR_WRITE_STAGE-1];
  reg [2*PZL_LOCK_FIELD_W-1:0] threshold_pipe[2:PZL_CPR_LOCK_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(PZL_CPR_WRITE_STAGE - 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[PZL_CPR_WRITE_STAGE-1:2], valid_s1};
    end
  end

  always @(posedge clk) begin : carried_fields
    integer stage;
    token_pipe[2]     <= token_s1;
    mod_pipe[2]       <= mod_s1;
    phase_pipe[2]     <= phase_s1;
    freq_pipe[2]      <= freq_s1;
    lock_pipe[2]      <= lock_s1;
    acq_pipe[2]       <= acq_s1;
    count_pipe[2]     <= count_s1;
    prev_i_pipe[2]    <= prev_i_s1;
    prev_q_pipe[2]    <= prev_q_s1;
    gain_pipe[2]      <= gain_s1;
    cacq_pipe[2]      <= cacq_s1;
    threshold_pipe[2] <= clock_cfg_s1[PZL_LOCK_ON_LSB+:2*PZL_LOCK_FIELD_W];
    freq_pipe[3]      <= freq_pipe[2];
    for (stage = 3; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin
      token_pipe[stage] <= token_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin
      phase_pipe[stage] <= phase_pipe[stage-1];
      acq_pipe[stage]   <= acq_pipe[stage-1];
      cacq_pipe[stage]  <= cacq_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_DECIDE_STAGE; stage = stage + 1) begin
      mod_pipe[stage] <= mod_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin
      count_pipe[stage] <= count_pipe[stage-1];
      gain_pipe[stage]  <= gain_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_LOCK_STAGE; stage = stage + 1) begin
      lock_pipe[stage]      <= lock_pipe[stage-1];
      prev_i_pipe[stage]    <= prev_i_pipe[stage-1];
      prev_q_pipe[stage]    <= prev_q_pipe[stage-1];
      threshold_pipe[stage] <= threshold_pipe[stage-1];
    end
  end

  // s1: table lookup, frequency detector gain
  wire [                     1:0] quadrant_s1;
  wire [    PZL_SINE_INDEX_W-1:0] offset_s1;
  wire [    PZL_SINE_INDEX_W-1:0] sine_index_s1;
  wire [      PZL_LOCK_AVG_W-1:0] average_shift_s1;
  wire [     PZL_GAIN_MANT_W-1:0] fll_mant_s1;
  reg  [    PZL_SINE_VALUE_W-1:0] sine_magnitude_s2;
  reg  [    PZL_SINE_VALUE_W-1:0] cosine_magnitude_s2;
  reg                             sine_negative_s2;
  reg                             cosine_negative_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_decay_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_plus_s2;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_minus_s2;
  reg  signed [PZL_CPR_FLL_TERM_W-1:0] fll_product_s2;
  reg  [          PZL_DATA_W-1:0] x_i_s2;
  reg  [          PZL_DATA_W-1:0] x_q_s2;

  assign quadrant_s1 = phase_s1[PZL_CPR_PHASE_W-1-:2];
  assign offset_s1 = phase_s1[PZL_CPR_INDEX_MSB-:PZL_SINE_INDEX_W];
  assign sine_index_s1 = quadrant_s1[0] ? ~offset_s1 : offset_s1;
  assign average_shift_s1 = clock_cfg_s1[PZL_LOCK_AVG_LSB+:PZL_LOCK_AVG_W];
  assign fll_mant_s1 = acq_s1 ? cacq_s1[0+:PZL_GAIN_MANT_W] : {PZL_GAIN_MANT_W{1'b0}};

  always @(posedge clk) begin
    sine_magnitude_s2   <= pzl_sine_value(sine_index_s1);
    cosine_magnitude_s2 <= pzl_sine_value(~sine_index_s1);
    sine_negative_s2    <= quadrant_s1[1];
    cosine_negative_s2  <= quadrant_s1[1] ^ quadrant_s1[0];
    metric_s2           <= metric_s1;
    metric_decay_s2     <= metric_s1 >>> average_shift_s1;
    vote_plus_s2        <= METRIC_ONE >>> average_shift_s1;
    vote_minus_s2       <= METRIC_MINUS_ONE >>> average_shift_s1;
    fll_product_s2      <= fd_s1 * $signed({1'b0, fll_mant_s1});
    x_i_s2              <= x_i_s1;
    x_q_s2              <= x_q_s1;
  end

  // s2: signed sine and cosine, frequency term shift
  wire [PZL_GAIN_SHIFT_W-1:0] fll_shift_s2 = cacq_pipe[2][CACQ_SHIFT_LSB+:PZL_GAIN_SHIFT_W];
  wire signed [PZL_CPR_FLL_WIDE_W-1:0] fll_wide_s2 = {fll_product_s2, {PZL_CPR_FLL_OFFSET{1'b0}}};
  // the term wraps modulo 2^32 like the frequency
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_CPR_FLL_WIDE_W-1:0] fll_shifted_s2 = fll_wide_s2 >>> fll_shift_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  signed [  PZL_CPR_TRIG_W-1:0] sine_s3;
  reg  signed [  PZL_CPR_TRIG_W-1:0] cosine_s3;
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_kept_s3;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_plus_s3;
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_minus_s3;
  reg         [  PZL_CPR_FREQ_W-1:0] fll_term_s3;
  reg  signed [      PZL_DATA_W-1:0] x_i_s3;
  reg  signed [      PZL_DATA_W-1:0] x_q_s3;

  always @(posedge clk) begin
    sine_s3        <= sine_negative_s2 ? -$signed({1'b0, sine_magnitude_s2}) : $signed({1'b0, sine_magnitude_s2});
    cosine_s3      <= cosine_negative_s2 ? -$signed({1'b0, cosine_magnitude_s2}) : $signed({1'b0, cosine_magnitude_s2});
    metric_kept_s3 <= metric_s2 - metric_decay_s2;
    vote_plus_s3   <= vote_plus_s2;
    vote_minus_s3  <= vote_minus_s2;
    fll_term_s3    <= fll_shifted_s2[PZL_CPR_FREQ_W-1:0];
    x_i_s3         <= x_i_s2;
    x_q_s3         <= x_q_s2;
  end

  // s3: derotation products, frequency term added
  reg  signed [  PZL_CPR_PROD_W-1:0] product_i_cos_s4;
  reg  signed [  PZL_CPR_PROD_W-1:0] product_q_sin_s4;
  reg  signed [  PZL_CPR_PROD_W-1:0] product_q_cos_s4;
  reg  signed [  PZL_CPR_PROD_W-1:0] product_i_sin_s4;
  reg  [PZL_CPR_FREQ_W-1:0] freq_early_pipe[4:PZL_CPR_WRITE_STAGE-1];
  reg  signed [PZL_CPR_METRIC_W-1:0] metric_kept_pipe [4:PZL_CPR_LOCK_STAGE-1];
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_plus_pipe   [4:PZL_CPR_LOCK_STAGE-1];
  reg  signed [PZL_CPR_METRIC_W-1:0] vote_minus_pipe  [4:PZL_CPR_LOCK_STAGE-1];

  always @(posedge clk) begin : derotation_products
    integer stage;
    product_i_cos_s4    <= x_i_s3 * cosine_s3;
    product_q_sin_s4    <= x_q_s3 * sine_s3;
    product_q_cos_s4    <= x_q_s3 * cosine_s3;
    product_i_sin_s4    <= x_i_s3 * sine_s3;
    freq_early_pipe[4]  <= freq_pipe[3] + fll_term_s3;
    metric_kept_pipe[4] <= metric_kept_s3;
    vote_plus_pipe[4]   <= vote_plus_s3;
    vote_minus_pipe[4]  <= vote_minus_s3;
    for (stage = 5; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin
      freq_early_pipe[stage] <= freq_early_pipe[stage-1];
    end
    for (stage = 5; stage <= PZL_CPR_LOCK_STAGE - 1; stage = stage + 1) begin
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

  // s6: magnitudes, signs and squares
  reg [PZL_CPR_ABS_W-1:0] abs_i_s7;
  reg [PZL_CPR_ABS_W-1:0] abs_q_s7;
  reg [PZL_CPR_POWER_W-1:0] square_i_s7;
  reg [PZL_CPR_POWER_W-1:0] square_q_s7;
  reg sign_pipe_i[7:PZL_CPR_DECIDE_STAGE+1];
  reg sign_pipe_q[7:PZL_CPR_DECIDE_STAGE+1];
  reg [PZL_DATA_W-1:0] z_i_pipe[7:PZL_CPR_OUT_STAGE];
  reg [PZL_DATA_W-1:0] z_q_pipe[7:PZL_CPR_OUT_STAGE];

  wire signed [PZL_CPR_ABS_W-1:0] z_i_wide_s6 = {z_i_s6[PZL_DATA_W-1], z_i_s6};
  wire signed [PZL_CPR_ABS_W-1:0] z_q_wide_s6 = {z_q_s6[PZL_DATA_W-1], z_q_s6};
  wire signed [PZL_CPR_POWER_W-1:0] square_i_s6 = z_i_s6 * z_i_s6;
  wire signed [PZL_CPR_POWER_W-1:0] square_q_s6 = z_q_s6 * z_q_s6;

  always @(posedge clk) begin : magnitudes
    integer stage;
    abs_i_s7       <= z_i_s6[PZL_DATA_W-1] ? -z_i_wide_s6 : z_i_wide_s6;
    abs_q_s7       <= z_q_s6[PZL_DATA_W-1] ? -z_q_wide_s6 : z_q_wide_s6;
    square_i_s7    <= square_i_s6;
    square_q_s7    <= square_q_s6;
    sign_pipe_i[7] <= z_i_s6[PZL_DATA_W-1];
    sign_pipe_q[7] <= z_q_s6[PZL_DATA_W-1];
    z_i_pipe[7]    <= z_i_s6;
    z_q_pipe[7]    <= z_q_s6;
    for (stage = 8; stage <= PZL_CPR_DECIDE_STAGE + 1; stage = stage + 1) begin
      sign_pipe_i[stage] <= sign_pipe_i[stage-1];
      sign_pipe_q[stage] <= sign_pipe_q[stage-1];
    end
    for (stage = 8; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin
      z_i_pipe[stage] <= z_i_pipe[stage-1];
      z_q_pipe[stage] <= z_q_pipe[stage-1];
    end
  end

  // s7: fold, power, point products
  reg [PZL_CPR_ABS_W-1:0] high_s8;
  reg [PZL_CPR_ABS_W-1:0] low_s8;
  reg i_dominant_s8;
  reg [PZL_CPR_POWER_W-1:0] power_s8;
  reg [PRODUCT_W-1:0] point_i_pipe[8:PZL_CPR_DECIDE_STAGE+1][POINT_ONE:POINT_SIN15];
  reg [PRODUCT_W-1:0] point_q_pipe[8:PZL_CPR_DECIDE_STAGE+1][POINT_ONE:POINT_SIN15];

  always @(posedge clk) begin : point_products
    integer stage;
    high_s8         <= (abs_i_s7 >= abs_q_s7) ? abs_i_s7 : abs_q_s7;
    low_s8          <= (abs_i_s7 >= abs_q_s7) ? abs_q_s7 : abs_i_s7;
    i_dominant_s8   <= abs_i_s7 >= abs_q_s7;
    power_s8        <= square_i_s7 + square_q_s7;
    point_i_pipe[8][POINT_ONE]   <= abs_i_s7 * PZL_CPR_POINT_ONE;
    point_i_pipe[8][POINT_COS45] <= abs_i_s7 * PZL_CPR_POINT_COS45;
    point_i_pipe[8][POINT_COS15] <= abs_i_s7 * PZL_CPR_POINT_COS15;
    point_i_pipe[8][POINT_SIN15] <= abs_i_s7 * PZL_CPR_POINT_SIN15;
    point_q_pipe[8][POINT_ONE]   <= abs_q_s7 * PZL_CPR_POINT_ONE;
    point_q_pipe[8][POINT_COS45] <= abs_q_s7 * PZL_CPR_POINT_COS45;
    point_q_pipe[8][POINT_COS15] <= abs_q_s7 * PZL_CPR_POINT_COS15;
    point_q_pipe[8][POINT_SIN15] <= abs_q_s7 * PZL_CPR_POINT_SIN15;
    for (stage = 9; stage <= PZL_CPR_DECIDE_STAGE + 1; stage = stage + 1) begin
      point_i_pipe[stage][POINT_ONE]   <= point_i_pipe[stage-1][POINT_ONE];
      point_i_pipe[stage][POINT_COS45] <= point_i_pipe[stage-1][POINT_COS45];
      point_i_pipe[stage][POINT_COS15] <= point_i_pipe[stage-1][POINT_COS15];
      point_i_pipe[stage][POINT_SIN15] <= point_i_pipe[stage-1][POINT_SIN15];
      point_q_pipe[stage][POINT_ONE]   <= point_q_pipe[stage-1][POINT_ONE];
      point_q_pipe[stage][POINT_COS45] <= point_q_pipe[stage-1][POINT_COS45];
      point_q_pipe[stage][POINT_COS15] <= point_q_pipe[stage-1][POINT_COS15];
      point_q_pipe[stage][POINT_SIN15] <= point_q_pipe[stage-1][POINT_SIN15];
    end
  end

  // s8: sector products and ring test
  reg [PZL_CPR_SECTOR_W-1:0] low_scaled_s9;
  reg [PZL_CPR_SECTOR_W-1:0] sector_34_s9;
  reg [PZL_CPR_SECTOR_W-1:0] sector_51_s9;
  reg [PZL_CPR_SECTOR_W-1:0] sector_106_s9;
  reg [PZL_CPR_SECTOR_W-1:0] sector_148_s9;
  reg [PZL_CPR_SECTOR_W-1:0] sector_171_s9;
  reg [PZL_CPR_SECTOR_W-1:0] sector_196_s9;
  reg i_dominant_s9;
  reg outer_s9;

  always @(posedge clk) begin
    low_scaled_s9 <= {low_s8, {PZL_CPR_SECTOR_SHIFT{1'b0}}};
    sector_34_s9  <= high_s8 * PZL_CPR_SECTOR_34;
    sector_51_s9  <= high_s8 * PZL_CPR_SECTOR_51;
    sector_106_s9 <= high_s8 * PZL_CPR_SECTOR_106;
    sector_148_s9 <= high_s8 * PZL_CPR_SECTOR_148;
    sector_171_s9 <= high_s8 * PZL_CPR_SECTOR_171;
    sector_196_s9 <= high_s8 * PZL_CPR_SECTOR_196;
    i_dominant_s9 <= i_dominant_s8;
    outer_s9      <= power_s8 >= PZL_CPR_RING_THRESHOLD;
  end

  // s9: sector tests and decision
  wire [MOD_W-1:0] mod_s9 = mod_pipe[PZL_CPR_DECIDE_STAGE];
  wire in_34_s9 = low_scaled_s9 >= sector_34_s9;
  wire in_51_s9 = low_scaled_s9 >= sector_51_s9;
  wire in_106_s9 = low_scaled_s9 >= sector_106_s9;
  wire in_148_s9 = low_scaled_s9 >= sector_148_s9;
  wire in_171_s9 = low_scaled_s9 >= sector_171_s9;
  wire in_196_s9 = low_scaled_s9 >= sector_196_s9;
  reg [POINT_SEL_W-1:0] point_c_s9;
  reg [POINT_SEL_W-1:0] point_s_s9;
  reg vote_s9;
  reg detect_s9;

  always @(*) begin
    point_c_s9 = POINT_ONE;
    point_s_s9 = POINT_ZERO;
    vote_s9    = i_dominant_s9;
    detect_s9  = 1'b1;
    case (mod_s9)
      PZL_MOD_QPSK: begin
        point_s_s9 = POINT_ONE;
        vote_s9    = in_106_s9;
      end
      PZL_MOD_8PSK: begin
        if (in_106_s9) begin
          point_c_s9 = POINT_COS45;
          point_s_s9 = POINT_COS45;
        end else if (!i_dominant_s9) begin
          point_c_s9 = POINT_ZERO;
          point_s_s9 = POINT_ONE;
        end
        vote_s9 = !in_51_s9 || in_171_s9;
      end
      PZL_MOD_16APSK: begin
        if (!outer_s9) begin
          point_c_s9 = POINT_COS45;
          point_s_s9 = POINT_COS45;
          vote_s9    = in_106_s9;
          detect_s9  = 1'b0;
        end else begin
          if (in_148_s9) begin
            point_c_s9 = POINT_COS45;
            point_s_s9 = POINT_COS45;
          end else if (i_dominant_s9) begin
            point_c_s9 = POINT_COS15;
            point_s_s9 = POINT_SIN15;
          end else begin
            point_c_s9 = POINT_SIN15;
            point_s_s9 = POINT_COS15;
          end
          vote_s9 = (in_34_s9 && !in_106_s9) || in_196_s9;
        end
      end
      default: begin
      end
    endcase
  end

  reg [POINT_SEL_W-1:0] point_c_s10;
  reg [POINT_SEL_W-1:0] point_s_s10;
  reg vote_s10;
  reg detect_s10;

  always @(posedge clk) begin
    point_c_s10 <= point_c_s9;
    point_s_s10 <= point_s_s9;
    vote_s10    <= vote_s9;
    detect_s10  <= detect_s9;
  end

  // s10: stripped symbol sums, metric
  function [PRODUCT_W-1:0] point_product;
    input [POINT_SEL_W-1:0] select;
    input [PRODUCT_W-1:0] one;
    input [PRODUCT_W-1:0] cos45;
    input [PRODUCT_W-1:0] cos15;
    input [PRODUCT_W-1:0] sin15;
    begin
      case (select)
        POINT_ONE:   point_product = one;
        POINT_COS45: point_product = cos45;
        POINT_COS15: point_product = cos15;
        POINT_SIN15: point_product = sin15;
        default:     point_product = {PRODUCT_W{1'b0}};
      endcase
    end
  endfunction

  localparam STAGE_10 = PZL_CPR_DECIDE_STAGE + 1;

  wire [PRODUCT_W-1:0] i_by_c_s10 = point_product(point_c_s10, point_i_pipe[STAGE_10][POINT_ONE],
                                                  point_i_pipe[STAGE_10][POINT_COS45],
                                                  point_i_pipe[STAGE_10][POINT_COS15],
                                                  point_i_pipe[STAGE_10][POINT_SIN15]);
  wire [PRODUCT_W-1:0] i_by_s_s10 = point_product(point_s_s10, point_i_pipe[STAGE_10][POINT_ONE],
                                                  point_i_pipe[STAGE_10][POINT_COS45],
                                                  point_i_pipe[STAGE_10][POINT_COS15],
                                                  point_i_pipe[STAGE_10][POINT_SIN15]);
  wire [PRODUCT_W-1:0] q_by_c_s10 = point_product(point_c_s10, point_q_pipe[STAGE_10][POINT_ONE],
                                                  point_q_pipe[STAGE_10][POINT_COS45],
                                                  point_q_pipe[STAGE_10][POINT_COS15],
                                                  point_q_pipe[STAGE_10][POINT_SIN15]);
  wire [PRODUCT_W-1:0] q_by_s_s10 = point_product(point_s_s10, point_q_pipe[STAGE_10][POINT_ONE],
                                                  point_q_pipe[STAGE_10][POINT_COS45],
                                                  point_q_pipe[STAGE_10][POINT_COS15],
                                                  point_q_pipe[STAGE_10][POINT_SIN15]);
  // the sign of y_Q picks the operand order, so one subtraction serves both signs
  wire negate_s10 = sign_pipe_i[STAGE_10] ^ sign_pipe_q[STAGE_10];
  wire [PRODUCT_W-1:0] minuend_s10 = negate_s10 ? i_by_s_s10 : q_by_c_s10;
  wire [PRODUCT_W-1:0] subtrahend_s10 = negate_s10 ? q_by_c_s10 : i_by_s_s10;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PZL_CPR_STRIP_W-1:0] strip_i_s11;
  reg signed [PZL_CPR_STRIP_W-1:0] strip_q_s11;
  /* verilator lint_on UNUSEDSIGNAL */
  reg detect_s11;
  reg signed [PZL_CPR_METRIC_W-1:0] metric_next_s11;

  always @(posedge clk) begin
    strip_i_s11     <= i_by_c_s10 + q_by_s_s10;
    strip_q_s11     <= minuend_s10 - subtrahend_s10;
    detect_s11      <= detect_s10;
    metric_next_s11 <= metric_kept_pipe[STAGE_10] + (vote_s10 ? vote_plus_pipe[STAGE_10] : vote_minus_pipe[STAGE_10]);
  end

  // s11: loop gain and detector products, lock
  wire signed [PZL_CPR_ERR_W-1:0] y_i_s11 = strip_i_s11[PZL_CPR_STRIP_W-1:PZL_CPR_POINT_SHIFT];
  wire signed [PZL_CPR_ERR_W-1:0] y_q_s11 = strip_q_s11[PZL_CPR_STRIP_W-1:PZL_CPR_POINT_SHIFT];
  wire signed [PZL_CPR_ERR_W-1:0] error_s11 = detect_s11 ? y_q_s11 : {PZL_CPR_ERR_W{1'b0}};
  wire signed [PZL_CPR_ERR_W-1:0] prev_i_s11 = prev_i_pipe[PZL_CPR_LOCK_STAGE];
  wire signed [PZL_CPR_ERR_W-1:0] prev_q_s11 = prev_q_pipe[PZL_CPR_LOCK_STAGE];
  wire [PZL_GAIN_MANT_W-1:0] kp_mant_s11 = gain_pipe[11][0+:PZL_GAIN_MANT_W];
  wire [PZL_GAIN_MANT_W-1:0] ki_mant_s11 = gain_pipe[11][PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_MANT_W];
  wire [2*PZL_LOCK_FIELD_W-1:0] threshold_s11 = threshold_pipe[PZL_CPR_LOCK_STAGE];
  wire signed [PZL_CPR_METRIC_W-1:0] lock_on_level_s11 = {
    2'b00, threshold_s11[PZL_LOCK_ON_LSB+:PZL_LOCK_FIELD_W], {PZL_CPR_LOCK_SHIFT{1'b0}}
  };
  wire signed [PZL_CPR_METRIC_W-1:0] lock_off_level_s11 = {
    2'b00, threshold_s11[PZL_LOCK_OFF_LSB+:PZL_LOCK_FIELD_W], {PZL_CPR_LOCK_SHIFT{1'b0}}
  };
  wire lock_next_s11 = lock_pipe[PZL_CPR_LOCK_STAGE] ? (metric_next_s11 >= lock_off_level_s11)
                                                     : (metric_next_s11 >= lock_on_level_s11);
  reg signed [PZL_CPR_TERM_W-1:0] kp_product_s12;
  reg signed [PZL_CPR_TERM_W-1:0] ki_product_s12;
  // the detector terms are floored, so their low bits have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PZL_CPR_FD_PROD_W-1:0] fd_forward_s12;
  reg signed [PZL_CPR_FD_PROD_W-1:0] fd_backward_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg lock_pipe_out[PZL_CPR_OUT_STAGE:PZL_CPR_WRITE_STAGE];
  reg signed [PZL_CPR_METRIC_W-1:0] metric_pipe_out[PZL_CPR_OUT_STAGE:PZL_CPR_WRITE_STAGE];
  reg [PZL_CPR_ERR_W-1:0] y_i_pipe[PZL_CPR_OUT_STAGE:PZL_CPR_WRITE_STAGE];
  reg [PZL_CPR_ERR_W-1:0] y_q_pipe[PZL_CPR_OUT_STAGE:PZL_CPR_WRITE_STAGE];

  always @(posedge clk) begin : loop_products
    integer stage;
    kp_product_s12 <= error_s11 * $signed({1'b0, kp_mant_s11});
    ki_product_s12 <= error_s11 * $signed({1'b0, ki_mant_s11});
    fd_forward_s12 <= y_q_s11 * prev_i_s11;
    fd_backward_s12 <= y_i_s11 * prev_q_s11;
    lock_pipe_out[PZL_CPR_OUT_STAGE] <= lock_next_s11;
    metric_pipe_out[PZL_CPR_OUT_STAGE] <= metric_next_s11;
    y_i_pipe[PZL_CPR_OUT_STAGE] <= y_i_s11;
    y_q_pipe[PZL_CPR_OUT_STAGE] <= y_q_s11;
    for (stage = PZL_CPR_OUT_STAGE + 1; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin
      lock_pipe_out[stage]   <= lock_pipe_out[stage-1];
      metric_pipe_out[stage] <= metric_pipe_out[stage-1];
      y_i_pipe[stage]        <= y_i_pipe[stage-1];
      y_q_pipe[stage]        <= y_q_pipe[stage-1];
    end
  end

  // s12: gain shifts, detector difference, counter step
  wire [PZL_GAIN_SHIFT_W-1:0] kp_shift_s12 = gain_pipe[12][PZL_GAIN_MANT_W+:PZL_GAIN_SHIFT_W];
  wire [PZL_GAIN_SHIFT_W-1:0] ki_shift_s12 = gain_pipe[12][2*PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_SHIFT_W];
  wire signed [PZL_CPR_WIDE_W-1:0] kp_wide_s12 = {kp_product_s12, {PZL_CPR_GAIN_OFFSET{1'b0}}};
  wire signed [PZL_CPR_WIDE_W-1:0] ki_wide_s12 = {ki_product_s12, {PZL_CPR_GAIN_OFFSET{1'b0}}};
  // loop terms wrap modulo 2^32 like phase and frequency
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_CPR_WIDE_W-1:0] kp_shifted_s12 = kp_wide_s12 >>> kp_shift_s12;
  wire signed [PZL_CPR_WIDE_W-1:0] ki_shifted_s12 = ki_wide_s12 >>> ki_shift_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PZL_CPR_FD_DIFF_W-1:0] fd_forward_floor_s12 = {
    fd_forward_s12[PZL_CPR_FD_PROD_W-1], fd_forward_s12[PZL_CPR_FD_PROD_W-1:PZL_CPR_FD_SHIFT]
  };
  wire signed [PZL_CPR_FD_DIFF_W-1:0] fd_backward_floor_s12 = {
    fd_backward_s12[PZL_CPR_FD_PROD_W-1], fd_backward_s12[PZL_CPR_FD_PROD_W-1:PZL_CPR_FD_SHIFT]
  };
  wire acq_s12 = acq_pipe[12];
  wire lock_s12 = lock_pipe_out[PZL_CPR_OUT_STAGE];
  wire [PZL_GAIN_MANT_W-1:0] fll_mant_s12 = cacq_pipe[12][0+:PZL_GAIN_MANT_W];
  wire [PZL_CPR_INTERVAL_W-1:0] interval_s12 = acq_s12 ? cacq_pipe[12][CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W]
                                                       : cacq_pipe[12][CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W];
  reg [PZL_CPR_PHASE_W-1:0] kp_term_s13;
  reg [PZL_CPR_FREQ_W-1:0] ki_term_s13;
  reg signed [PZL_CPR_FD_DIFF_W-1:0] fd_diff_s13;
  reg [PZL_CPR_COUNT_W-1:0] count_plus_s13;
  reg [PZL_CPR_COUNT_W-1:0] count_limit_s13;
  reg advance_s13;
  reg fll_on_s13;

  always @(posedge clk) begin
    kp_term_s13     <= kp_shifted_s12[PZL_CPR_PHASE_W-1:0];
    ki_term_s13     <= ki_shifted_s12[PZL_CPR_FREQ_W-1:0];
    fd_diff_s13     <= fd_forward_floor_s12 - fd_backward_floor_s12;
    count_plus_s13  <= count_pipe[12] + 1'b1;
    count_limit_s13 <= {{(PZL_CPR_COUNT_W - 1) {1'b0}}, 1'b1} << interval_s12;
    advance_s13     <= acq_s12 ? lock_s12 : !lock_s12;
    fll_on_s13      <= fll_mant_s12 != {PZL_GAIN_MANT_W{1'b0}};
  end

  // s13: integrator, proportional path, detector saturation, acquisition state
  localparam signed [PZL_CPR_FD_DIFF_W-1:0] FD_MAX = (1 <<< (PZL_CPR_FD_W - 1)) - 1;
  localparam signed [PZL_CPR_FD_DIFF_W-1:0] FD_MIN = -(1 <<< (PZL_CPR_FD_W - 1));
  wire reached_s13 = count_plus_s13 == count_limit_s13;
  wire acq_s13 = acq_pipe[13];
  reg [PZL_CPR_FREQ_W-1:0] freq_next_s14;
  reg [PZL_CPR_PHASE_W-1:0] phase_partial_s14;
  reg [PZL_CPR_FD_W-1:0] fd_next_s14;
  reg acq_next_s14;
  reg [PZL_CPR_COUNT_W-1:0] count_next_s14;

  always @(posedge clk) begin
    freq_next_s14     <= freq_early_pipe[13] + ki_term_s13;
    phase_partial_s14 <= phase_pipe[13] + kp_term_s13;
    if (fd_diff_s13 > FD_MAX) begin
      fd_next_s14 <= FD_MAX[PZL_CPR_FD_W-1:0];
    end else if (fd_diff_s13 < FD_MIN) begin
      fd_next_s14 <= FD_MIN[PZL_CPR_FD_W-1:0];
    end else begin
      fd_next_s14 <= fd_diff_s13[PZL_CPR_FD_W-1:0];
    end
    acq_next_s14   <= fll_on_s13 && (acq_s13 ^ (advance_s13 && reached_s13));
    count_next_s14 <= (fll_on_s13 && advance_s13 && !reached_s13) ? count_plus_s13 : {PZL_CPR_COUNT_W{1'b0}};
  end

  // s14: phase update, write back
  wire [SLOT_W-1:0] slot_s14 = token_pipe[PZL_CPR_WRITE_STAGE][TOKEN_W-1-:SLOT_W];
  wire [PZL_CPR_PHASE_W-1:0] phase_next_s14 = phase_partial_s14 + freq_next_s14;
  wire write_s14 = valid_pipe[PZL_CPR_WRITE_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_state  <= {(PZL_CPR_PHASE_W * NUM_CARRIERS) {1'b0}};
      freq_state   <= {(PZL_CPR_FREQ_W * NUM_CARRIERS) {1'b0}};
      metric_state <= {(PZL_CPR_METRIC_W * NUM_CARRIERS) {1'b0}};
      lock_state   <= {NUM_CARRIERS{1'b0}};
      acq_state    <= {NUM_CARRIERS{1'b0}};
      count_state  <= {(PZL_CPR_COUNT_W * NUM_CARRIERS) {1'b0}};
      prev_i_state <= {(PZL_CPR_ERR_W * NUM_CARRIERS) {1'b0}};
      prev_q_state <= {(PZL_CPR_ERR_W * NUM_CARRIERS) {1'b0}};
      fd_state     <= {(PZL_CPR_FD_W * NUM_CARRIERS) {1'b0}};
    end else if (write_s14) begin
      phase_state[slot_s14*PZL_CPR_PHASE_W+:PZL_CPR_PHASE_W]    <= phase_next_s14;
      freq_state[slot_s14*PZL_CPR_FREQ_W+:PZL_CPR_FREQ_W]       <= freq_next_s14;
      metric_state[slot_s14*PZL_CPR_METRIC_W+:PZL_CPR_METRIC_W] <= metric_pipe_out[PZL_CPR_WRITE_STAGE];
      lock_state[slot_s14]                                       <= lock_pipe_out[PZL_CPR_WRITE_STAGE];
      acq_state[slot_s14]                                        <= acq_next_s14;
      count_state[slot_s14*PZL_CPR_COUNT_W+:PZL_CPR_COUNT_W]    <= count_next_s14;
      prev_i_state[slot_s14*PZL_CPR_ERR_W+:PZL_CPR_ERR_W]       <= y_i_pipe[PZL_CPR_WRITE_STAGE];
      prev_q_state[slot_s14*PZL_CPR_ERR_W+:PZL_CPR_ERR_W]       <= y_q_pipe[PZL_CPR_WRITE_STAGE];
      fd_state[slot_s14*PZL_CPR_FD_W+:PZL_CPR_FD_W]             <= fd_next_s14;
    end
  end

  // output token
  wire [TOKEN_W-1:0] token_s12 = token_pipe[PZL_CPR_OUT_STAGE];

  assign cpr_valid     = valid_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_slot      = token_s12[TOKEN_W-1-:SLOT_W];
  assign cpr_first     = token_s12[2];
  assign cpr_apply     = token_s12[1];
  assign cpr_tlock     = token_s12[0];
  assign cpr_clock     = lock_pipe_out[PZL_CPR_OUT_STAGE];
  assign cpr_i         = z_i_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_q         = z_q_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_lock      = lock_state;
  assign cpr_acquiring = acq_state;
  assign cpr_freq      = freq_state;

endmodule
