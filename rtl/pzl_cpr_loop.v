module pzl_cpr_loop (
    clk,
    rst_n,
    stage_clk,
    pre_valid,
    pre_slot,
    first_s0,
    mod_s1,
    gain_s1,
    cacq_s1,
    error_s11,
    lock_s11,
    acq_s11,
    write_s14,
    slot_s14,
    write_s15,
    slot_s15,
    lock_s14,
    metric_s14,
    y_i_s14,
    y_q_s14,
    w_i_s14,
    w_q_s14,
    phase_s1,
    metric_s1,
    lock_s1,
    prev_i_s1,
    prev_q_s1,
    clock_s13,
    freq_state,
    lock_state,
    acq_state
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_cpr_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);

  // packed acquisition fields
  localparam CACQ_SHIFT_LSB = PZL_GAIN_MANT_W;
  localparam CACQ_DWELL_LSB = PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W;
  localparam CACQ_LOSS_LSB = CACQ_DWELL_LSB + PZL_CPR_INTERVAL_W;

  // grid point selects of the frequency detector
  localparam MOD_W = 2;
  localparam POINT_SEL_W = 3;
  localparam [POINT_SEL_W-1:0] POINT_ZERO = 3'd0;
  localparam [POINT_SEL_W-1:0] POINT_ONE = 3'd1;
  localparam [POINT_SEL_W-1:0] POINT_COS45 = 3'd2;
  localparam [POINT_SEL_W-1:0] POINT_COS30 = 3'd3;
  localparam [POINT_SEL_W-1:0] POINT_SIN30 = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire [PZL_CPR_READBACK_STAGE:1] stage_clk;

  input wire pre_valid;
  input wire [SLOT_W-1:0] pre_slot;
  input wire first_s0;
  input wire [MOD_W-1:0] mod_s1;
  input wire [PZL_CPR_GAIN_W-1:0] gain_s1;
  input wire [PZL_CPR_CACQ_W-1:0] cacq_s1;
  input wire signed [PZL_CPR_ERR_W-1:0] error_s11;
  input wire lock_s11;
  output wire acq_s11;
  input wire write_s14;
  input wire [SLOT_W-1:0] slot_s14;
  input wire write_s15;
  input wire [SLOT_W-1:0] slot_s15;
  input wire lock_s14;
  input wire [PZL_CPR_METRIC_W-1:0] metric_s14;
  input wire [PZL_CPR_ERR_W-1:0] y_i_s14;
  input wire [PZL_CPR_ERR_W-1:0] y_q_s14;
  input wire [PZL_CPR_FD_W-1:0] w_i_s14;
  input wire [PZL_CPR_FD_W-1:0] w_q_s14;

  output reg [PZL_CPR_PHASE_W-1:0] phase_s1;
  output reg signed [PZL_CPR_METRIC_W-1:0] metric_s1;
  output reg lock_s1;
  output reg [PZL_CPR_ERR_W-1:0] prev_i_s1;
  output reg [PZL_CPR_ERR_W-1:0] prev_q_s1;
  output reg clock_s13;
  output wire [PZL_CPR_FREQ_W*NUM_CARRIERS-1:0] freq_state;
  output wire [NUM_CARRIERS-1:0] lock_state;
  output wire [NUM_CARRIERS-1:0] acq_state;

  // context word, read one cycle ahead of s0
  wire [PZL_CPR_CTX_W-1:0] context_s0;
  wire [PZL_CPR_CTX_W-1:0] context_s14;

  pzl_ram_1r1w #(
      .WIDTH(PZL_CPR_CTX_W),
      .DEPTH(NUM_CARRIERS)
  ) u_context (
      .clk    (clk),
      .rd_en  (pre_valid),
      .rd_addr(pre_slot),
      .rd_data(context_s0),
      .wr_en  (write_s14),
      .wr_addr(slot_s14),
      .wr_data(context_s14)
  );

  // state read, first starts from the initial state
  reg        [ PZL_CPR_FREQ_W-1:0] freq_s1;
  reg                              acq_s1;
  reg        [PZL_CPR_COUNT_W-1:0] count_s1;
  reg        [   PZL_CPR_FD_W-1:0] w_i_s1;
  reg        [   PZL_CPR_FD_W-1:0] w_q_s1;

  always @(posedge stage_clk[1]) begin
    if (first_s0) begin
      phase_s1  <= {PZL_CPR_PHASE_W{1'b0}};
      freq_s1   <= {PZL_CPR_FREQ_W{1'b0}};
      metric_s1 <= {PZL_CPR_METRIC_W{1'b0}};
      lock_s1   <= 1'b0;
      acq_s1    <= 1'b1;
      count_s1  <= {PZL_CPR_COUNT_W{1'b0}};
      prev_i_s1 <= {PZL_CPR_ERR_W{1'b0}};
      prev_q_s1 <= {PZL_CPR_ERR_W{1'b0}};
      w_i_s1    <= {PZL_CPR_FD_W{1'b0}};
      w_q_s1    <= {PZL_CPR_FD_W{1'b0}};
    end else begin
      phase_s1  <= context_s0[PZL_CPR_CTX_PHASE_LSB+:PZL_CPR_PHASE_W];
      freq_s1   <= context_s0[PZL_CPR_CTX_FREQ_LSB+:PZL_CPR_FREQ_W];
      metric_s1 <= context_s0[PZL_CPR_CTX_METRIC_LSB+:PZL_CPR_METRIC_W];
      lock_s1   <= context_s0[PZL_CPR_CTX_LOCK_BIT];
      acq_s1    <= context_s0[PZL_CPR_CTX_ACQ_BIT];
      count_s1  <= context_s0[PZL_CPR_CTX_COUNT_LSB+:PZL_CPR_COUNT_W];
      prev_i_s1 <= context_s0[PZL_CPR_CTX_PREV_I_LSB+:PZL_CPR_ERR_W];
      prev_q_s1 <= context_s0[PZL_CPR_CTX_PREV_Q_LSB+:PZL_CPR_ERR_W];
      w_i_s1    <= context_s0[PZL_CPR_CTX_W_I_LSB+:PZL_CPR_FD_W];
      w_q_s1    <= context_s0[PZL_CPR_CTX_W_Q_LSB+:PZL_CPR_FD_W];
    end
  end

  // s1: acquisition gain boost, counter step and limit
  localparam KP_SHIFT_LSB = PZL_GAIN_MANT_W;
  localparam KI_SHIFT_LSB = 2 * PZL_GAIN_MANT_W + PZL_GAIN_SHIFT_W;
  localparam [PZL_GAIN_SHIFT_W-1:0] KP_BOOST = PZL_CPR_ACQ_KP_BOOST;
  localparam [PZL_GAIN_SHIFT_W-1:0] KI_BOOST = PZL_CPR_ACQ_KI_BOOST;

  wire [PZL_GAIN_SHIFT_W-1:0] kp_boost_s1 = acq_s1 ? (KP_BOOST >> lock_s1) : {PZL_GAIN_SHIFT_W{1'b0}};
  wire [PZL_GAIN_SHIFT_W-1:0] ki_boost_s1 = acq_s1 ? (KI_BOOST >> lock_s1) : {PZL_GAIN_SHIFT_W{1'b0}};
  wire [PZL_GAIN_SHIFT_W-1:0] kp_shift_s1 = gain_s1[KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W];
  wire [PZL_GAIN_SHIFT_W-1:0] ki_shift_s1 = gain_s1[KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W];
  wire [PZL_GAIN_SHIFT_W-1:0] kp_boosted_s1 = (kp_shift_s1 > kp_boost_s1) ? kp_shift_s1 - kp_boost_s1
                                                                         : {PZL_GAIN_SHIFT_W{1'b0}};
  wire [PZL_GAIN_SHIFT_W-1:0] ki_boosted_s1 = (ki_shift_s1 > ki_boost_s1) ? ki_shift_s1 - ki_boost_s1
                                                                         : {PZL_GAIN_SHIFT_W{1'b0}};
  wire [PZL_CPR_GAIN_W-1:0] gain_boosted_s1 = {
    ki_boosted_s1,
    gain_s1[PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_MANT_W],
    kp_boosted_s1,
    gain_s1[0+:PZL_GAIN_MANT_W]
  };
  wire [PZL_CPR_INTERVAL_W-1:0] interval_s1 = acq_s1 ? cacq_s1[CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W]
                                                     : cacq_s1[CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W];

  reg [PZL_CPR_COUNT_W-1:0] count_limit_s2;

  always @(posedge stage_clk[2]) begin
    count_limit_s2 <= {{(PZL_CPR_COUNT_W - 1) {1'b0}}, 1'b1} << interval_s1;
  end

  // carried fields
  genvar stage;

  wire [PZL_CPR_PHASE_W-1:0] phase_pipe[1:PZL_CPR_WRITE_STAGE - 1];

  assign phase_pipe[1] = phase_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin : g_phase
      reg [PZL_CPR_PHASE_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= phase_pipe[stage-1];
      end

      assign phase_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_FREQ_W-1:0] freq_pipe[1:PZL_CPR_FLL_STAGE];

  assign freq_pipe[1] = freq_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_FLL_STAGE; stage = stage + 1) begin : g_freq
      reg [PZL_CPR_FREQ_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= freq_pipe[stage-1];
      end

      assign freq_pipe[stage] = value;
    end
  endgenerate

  wire acq_pipe[1:PZL_CPR_ACQ_STAGE];

  assign acq_pipe[1] = acq_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_ACQ_STAGE; stage = stage + 1) begin : g_acq
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= acq_pipe[stage-1];
      end

      assign acq_pipe[stage] = value;
    end
  endgenerate

  wire fll_on_pipe[1:PZL_CPR_ACQ_STAGE];

  assign fll_on_pipe[1] = cacq_s1[0+:PZL_GAIN_MANT_W] != {PZL_GAIN_MANT_W{1'b0}};

  generate
    for (stage = 2; stage <= PZL_CPR_ACQ_STAGE; stage = stage + 1) begin : g_fll_on
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= fll_on_pipe[stage-1];
      end

      assign fll_on_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_COUNT_W-1:0] count_plus_pipe[1:PZL_CPR_ACQ_STAGE];

  assign count_plus_pipe[1] = count_s1 + 1'b1;

  generate
    for (stage = 2; stage <= PZL_CPR_ACQ_STAGE; stage = stage + 1) begin : g_count_plus
      reg [PZL_CPR_COUNT_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= count_plus_pipe[stage-1];
      end

      assign count_plus_pipe[stage] = value;
    end
  endgenerate

  wire reached_pipe[2:PZL_CPR_ACQ_STAGE];

  assign reached_pipe[2] = count_plus_pipe[2] == count_limit_s2;

  generate
    for (stage = 3; stage <= PZL_CPR_ACQ_STAGE; stage = stage + 1) begin : g_reached
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= reached_pipe[stage-1];
      end

      assign reached_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_GAIN_W-1:0] gain_pipe[1:PZL_CPR_GAIN_STAGE];

  assign gain_pipe[1] = gain_boosted_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_GAIN_STAGE; stage = stage + 1) begin : g_gain
      reg [PZL_CPR_GAIN_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= gain_pipe[stage-1];
      end

      assign gain_pipe[stage] = value;
    end
  endgenerate

  // modulation, for the detector grid
  wire [MOD_W-1:0] mod_pipe[1:PZL_CPR_FOLD_SELECT_STAGE];

  assign mod_pipe[1] = mod_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_FOLD_SELECT_STAGE; stage = stage + 1) begin : g_mod
      reg [MOD_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= mod_pipe[stage-1];
      end

      assign mod_pipe[stage] = value;
    end
  endgenerate

  // s1: stored differential product, magnitudes and signs
  localparam [PZL_CPR_FOLD_PROD_W-1:0] FOLD_VALUE_COS45 = PZL_CPR_POINT_COS45;
  localparam [PZL_CPR_FOLD_PROD_W-1:0] FOLD_VALUE_COS30 = PZL_CPR_POINT_COS30;
  localparam ONE_SHIFT = PZL_CPR_POINT_SHIFT;
  localparam HALF_SHIFT = PZL_CPR_POINT_SHIFT - 1;
  localparam ONE_PAD = PZL_CPR_FOLD_PROD_W - PZL_CPR_FOLD_ABS_W - ONE_SHIFT;
  localparam HALF_PAD = PZL_CPR_FOLD_PROD_W - PZL_CPR_FOLD_ABS_W - HALF_SHIFT;

  wire signed [PZL_CPR_FOLD_ABS_W-1:0] w_i_wide_s1 = {w_i_s1[PZL_CPR_FD_W-1], w_i_s1};
  wire signed [PZL_CPR_FOLD_ABS_W-1:0] w_q_wide_s1 = {w_q_s1[PZL_CPR_FD_W-1], w_q_s1};
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_abs_i_s2;
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_abs_q_s2;
  reg fold_negate_s2;

  always @(posedge stage_clk[2]) begin
    fold_abs_i_s2  <= w_i_s1[PZL_CPR_FD_W-1] ? -w_i_wide_s1 : w_i_wide_s1;
    fold_abs_q_s2  <= w_q_s1[PZL_CPR_FD_W-1] ? -w_q_wide_s1 : w_q_wide_s1;
    fold_negate_s2 <= w_i_s1[PZL_CPR_FD_W-1] ^ w_q_s1[PZL_CPR_FD_W-1];
  end

  // s2: fold and point products
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_high_s3;
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_low_s3;
  reg fold_i_dominant_s3;
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_abs_i_s3;
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_abs_q_s3;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_i_cos45_s3;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_i_cos30_s3;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_q_cos45_s3;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_q_cos30_s3;
  reg fold_negate_s3;

  always @(posedge stage_clk[3]) begin
    fold_high_s3       <= (fold_abs_i_s2 >= fold_abs_q_s2) ? fold_abs_i_s2 : fold_abs_q_s2;
    fold_low_s3        <= (fold_abs_i_s2 >= fold_abs_q_s2) ? fold_abs_q_s2 : fold_abs_i_s2;
    fold_i_dominant_s3 <= fold_abs_i_s2 >= fold_abs_q_s2;
    fold_abs_i_s3      <= fold_abs_i_s2;
    fold_abs_q_s3      <= fold_abs_q_s2;
    fold_i_cos45_s3    <= fold_abs_i_s2 * FOLD_VALUE_COS45;
    fold_i_cos30_s3    <= fold_abs_i_s2 * FOLD_VALUE_COS30;
    fold_q_cos45_s3    <= fold_abs_q_s2 * FOLD_VALUE_COS45;
    fold_q_cos30_s3    <= fold_abs_q_s2 * FOLD_VALUE_COS30;
    fold_negate_s3     <= fold_negate_s2;
  end

  // s3: sector products
  reg [PZL_CPR_FOLD_SECTOR_W-1:0] fold_low_scaled_s4;
  reg [PZL_CPR_FOLD_SECTOR_W-1:0] fold_sector_69_s4;
  reg [PZL_CPR_FOLD_SECTOR_W-1:0] fold_sector_106_s4;
  reg fold_i_dominant_s4;
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_abs_i_s4;
  reg [PZL_CPR_FOLD_ABS_W-1:0] fold_abs_q_s4;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_i_cos45_s4;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_i_cos30_s4;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_q_cos45_s4;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_q_cos30_s4;
  reg fold_negate_s4;

  always @(posedge stage_clk[4]) begin
    fold_low_scaled_s4 <= {fold_low_s3, {PZL_CPR_SECTOR_SHIFT{1'b0}}};
    fold_sector_69_s4  <= fold_high_s3 * PZL_CPR_SECTOR_69;
    fold_sector_106_s4 <= fold_high_s3 * PZL_CPR_SECTOR_106;
    fold_i_dominant_s4 <= fold_i_dominant_s3;
    fold_abs_i_s4      <= fold_abs_i_s3;
    fold_abs_q_s4      <= fold_abs_q_s3;
    fold_i_cos45_s4    <= fold_i_cos45_s3;
    fold_i_cos30_s4    <= fold_i_cos30_s3;
    fold_q_cos45_s4    <= fold_q_cos45_s3;
    fold_q_cos30_s4    <= fold_q_cos30_s3;
    fold_negate_s4     <= fold_negate_s3;
  end

  // s4: grid point of the differential product
  wire fold_in_69_s4 = fold_low_scaled_s4 >= fold_sector_69_s4;
  wire fold_in_106_s4 = fold_low_scaled_s4 >= fold_sector_106_s4;
  reg [POINT_SEL_W-1:0] fold_c_s4;
  reg [POINT_SEL_W-1:0] fold_s_s4;

  always @(*) begin
    fold_c_s4 = POINT_ONE;
    fold_s_s4 = POINT_ZERO;
    if (mod_pipe[PZL_CPR_FOLD_SELECT_STAGE] == PZL_MOD_8PSK && fold_in_106_s4) begin
      fold_c_s4 = POINT_COS45;
      fold_s_s4 = POINT_COS45;
    end else if (mod_pipe[PZL_CPR_FOLD_SELECT_STAGE] == PZL_MOD_16APSK && fold_in_69_s4) begin
      fold_c_s4 = fold_i_dominant_s4 ? POINT_COS30 : POINT_SIN30;
      fold_s_s4 = fold_i_dominant_s4 ? POINT_SIN30 : POINT_COS30;
    end else if (mod_pipe[PZL_CPR_FOLD_SELECT_STAGE] != PZL_MOD_BPSK && !fold_i_dominant_s4) begin
      fold_c_s4 = POINT_ZERO;
      fold_s_s4 = POINT_ONE;
    end
  end

  function [PZL_CPR_FOLD_PROD_W-1:0] fold_product;
    input [POINT_SEL_W-1:0] select;
    input [PZL_CPR_FOLD_ABS_W-1:0] magnitude;
    input [PZL_CPR_FOLD_PROD_W-1:0] cos45;
    input [PZL_CPR_FOLD_PROD_W-1:0] cos30;
    begin
      case (select)
        POINT_ONE:   fold_product = {{ONE_PAD{1'b0}}, magnitude, {ONE_SHIFT{1'b0}}};
        POINT_COS45: fold_product = cos45;
        POINT_COS30: fold_product = cos30;
        POINT_SIN30: fold_product = {{HALF_PAD{1'b0}}, magnitude, {HALF_SHIFT{1'b0}}};
        default:     fold_product = {PZL_CPR_FOLD_PROD_W{1'b0}};
      endcase
    end
  endfunction

  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_q_by_c_s5;
  reg [PZL_CPR_FOLD_PROD_W-1:0] fold_i_by_s_s5;
  reg fold_negate_s5;

  always @(posedge stage_clk[5]) begin
    fold_q_by_c_s5 <= fold_product(fold_c_s4, fold_abs_q_s4, fold_q_cos45_s4, fold_q_cos30_s4);
    fold_i_by_s_s5 <= fold_product(fold_s_s4, fold_abs_i_s4, fold_i_cos45_s4, fold_i_cos30_s4);
    fold_negate_s5 <= fold_negate_s4;
  end

  // s5: signed difference, operand order by the sign as for y_Q
  wire [PZL_CPR_FOLD_DIFF_W-1:0] fold_q_by_c_wide_s5 = {1'b0, fold_q_by_c_s5};
  wire [PZL_CPR_FOLD_DIFF_W-1:0] fold_i_by_s_wide_s5 = {1'b0, fold_i_by_s_s5};
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PZL_CPR_FOLD_DIFF_W-1:0] fold_diff_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge stage_clk[6]) begin
    fold_diff_s6 <= fold_negate_s5 ? fold_i_by_s_wide_s5 - fold_q_by_c_wide_s5
                                   : fold_q_by_c_wide_s5 - fold_i_by_s_wide_s5;
  end

  // s6: detector output
  localparam signed [PZL_CPR_FD_DIFF_W-1:0] FD_MAX = (1 <<< (PZL_CPR_FD_W - 1)) - 1;
  localparam signed [PZL_CPR_FD_DIFF_W-1:0] FD_MIN = -(1 <<< (PZL_CPR_FD_W - 1));

  wire signed [PZL_CPR_FD_DIFF_W-1:0] fold_floor_s6 = fold_diff_s6[PZL_CPR_POINT_SHIFT+:PZL_CPR_FD_DIFF_W];
  reg signed [PZL_CPR_FD_W-1:0] fd_s7;

  always @(posedge stage_clk[PZL_CPR_FD_STAGE]) begin
    if (fold_floor_s6 > FD_MAX) begin
      fd_s7 <= FD_MAX[PZL_CPR_FD_W-1:0];
    end else if (fold_floor_s6 < FD_MIN) begin
      fd_s7 <= FD_MIN[PZL_CPR_FD_W-1:0];
    end else begin
      fd_s7 <= fold_floor_s6[PZL_CPR_FD_W-1:0];
    end
  end

  // s1: frequency detector gain, only while acquiring without lock
  wire fll_active_pipe[1:PZL_CPR_FLL_STAGE];
  wire [PZL_GAIN_MANT_W-1:0] fll_mant_pipe[1:PZL_CPR_FD_STAGE];
  wire [PZL_GAIN_SHIFT_W-1:0] fll_shift_pipe[1:PZL_CPR_FD_STAGE+1];

  assign fll_active_pipe[1] = acq_s1 && !lock_s1;
  assign fll_mant_pipe[1] = fll_active_pipe[1] ? cacq_s1[0+:PZL_GAIN_MANT_W] : {PZL_GAIN_MANT_W{1'b0}};
  assign fll_shift_pipe[1] = cacq_s1[CACQ_SHIFT_LSB+:PZL_GAIN_SHIFT_W];

  generate
    for (stage = 2; stage <= PZL_CPR_FLL_STAGE; stage = stage + 1) begin : g_fll_active
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= fll_active_pipe[stage-1];
      end

      assign fll_active_pipe[stage] = value;
    end

    for (stage = 2; stage <= PZL_CPR_FD_STAGE; stage = stage + 1) begin : g_fll_mant
      reg [PZL_GAIN_MANT_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= fll_mant_pipe[stage-1];
      end

      assign fll_mant_pipe[stage] = value;
    end

    for (stage = 2; stage <= PZL_CPR_FD_STAGE + 1; stage = stage + 1) begin : g_fll_shift
      reg [PZL_GAIN_SHIFT_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= fll_shift_pipe[stage-1];
      end

      assign fll_shift_pipe[stage] = value;
    end
  endgenerate

  // s7: frequency term product
  reg signed [PZL_CPR_FLL_TERM_W-1:0] fll_product_s8;

  always @(posedge stage_clk[PZL_CPR_FD_STAGE+1]) begin
    fll_product_s8 <= fd_s7 * $signed({1'b0, fll_mant_pipe[PZL_CPR_FD_STAGE]});
  end

  // s8: frequency term shift
  wire signed [PZL_CPR_FLL_WIDE_W-1:0] fll_wide_s8 = {fll_product_s8, {PZL_CPR_FLL_OFFSET{1'b0}}};
  reg signed [PZL_CPR_FLL_WIDE_W-1:0] fll_term_s9;

  always @(posedge stage_clk[PZL_CPR_FLL_STAGE]) begin
    fll_term_s9 <= fll_wide_s8 >>> fll_shift_pipe[PZL_CPR_FD_STAGE+1];
  end

  // s9: frequency term added at full width
  localparam SUM_W = PZL_CPR_FLL_WIDE_W + 1;

  wire signed [SUM_W-1:0] freq_wide_s9 = {
    {(SUM_W - PZL_CPR_FREQ_W) {freq_pipe[PZL_CPR_FLL_STAGE][PZL_CPR_FREQ_W-1]}}, freq_pipe[PZL_CPR_FLL_STAGE]
  };
  reg signed [SUM_W-1:0] freq_sum_s10;
  reg [PZL_CPR_FREQ_W-1:0] freq_kept_s10;
  reg fll_active_s10;

  always @(posedge stage_clk[PZL_CPR_LIMIT_STAGE]) begin
    freq_sum_s10   <= freq_wide_s9 + {fll_term_s9[PZL_CPR_FLL_WIDE_W-1], fll_term_s9};
    freq_kept_s10  <= freq_pipe[PZL_CPR_FLL_STAGE];
    fll_active_s10 <= fll_active_pipe[PZL_CPR_FLL_STAGE];
  end

  // s10: frequency limit, in range when the bits above it all equal the sign
  localparam [PZL_CPR_FREQ_W-1:0] FREQ_MAX = (1 << PZL_CPR_FREQ_LIMIT_SHIFT) - 1;
  localparam [PZL_CPR_FREQ_W-1:0] FREQ_MIN = -(1 << PZL_CPR_FREQ_LIMIT_SHIFT);

  wire [SUM_W-PZL_CPR_FREQ_LIMIT_SHIFT-1:0] freq_high_s10 = freq_sum_s10[SUM_W-1:PZL_CPR_FREQ_LIMIT_SHIFT];
  wire freq_in_range_s10 = (&freq_high_s10) || !(|freq_high_s10);
  reg [PZL_CPR_FREQ_W-1:0] freq_limited_s10;

  always @(*) begin
    if (!fll_active_s10) begin
      freq_limited_s10 = freq_kept_s10;
    end else if (freq_in_range_s10) begin
      freq_limited_s10 = freq_sum_s10[PZL_CPR_FREQ_W-1:0];
    end else if (freq_sum_s10[SUM_W-1]) begin
      freq_limited_s10 = FREQ_MIN;
    end else begin
      freq_limited_s10 = FREQ_MAX;
    end
  end

  wire [PZL_CPR_FREQ_W-1:0] freq_early_pipe[PZL_CPR_LIMIT_STAGE:PZL_CPR_WRITE_STAGE - 1];

  assign freq_early_pipe[PZL_CPR_LIMIT_STAGE] = freq_limited_s10;

  generate
    for (stage = PZL_CPR_LIMIT_STAGE + 1; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin : g_freq_early
      reg [PZL_CPR_FREQ_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= freq_early_pipe[stage-1];
      end

      assign freq_early_pipe[stage] = value;
    end
  endgenerate

  // s11: acquisition state, reported lock
  assign acq_s11 = acq_pipe[PZL_CPR_ACQ_STAGE];
  wire fll_on_s11 = fll_on_pipe[PZL_CPR_ACQ_STAGE];
  wire reached_s11 = reached_pipe[PZL_CPR_ACQ_STAGE];
  wire advance_s11 = acq_s11 ? lock_s11 : !lock_s11;
  wire acq_next_s11 = fll_on_s11 && (acq_s11 ^ (advance_s11 && reached_s11));
  wire [PZL_CPR_COUNT_W-1:0] count_next_s11 = (fll_on_s11 && advance_s11 && !reached_s11)
                                            ? count_plus_pipe[PZL_CPR_ACQ_STAGE] : {PZL_CPR_COUNT_W{1'b0}};
  reg clock_s12;

  always @(posedge stage_clk[PZL_CPR_ACQ_STAGE+1]) begin
    clock_s12 <= lock_s11 && !acq_next_s11;
  end

  always @(posedge stage_clk[PZL_CPR_OUT_STAGE]) begin
    clock_s13 <= clock_s12;
  end

  wire acq_next_pipe[PZL_CPR_ACQ_STAGE:PZL_CPR_WRITE_STAGE];

  assign acq_next_pipe[PZL_CPR_ACQ_STAGE] = acq_next_s11;

  generate
    for (stage = PZL_CPR_ACQ_STAGE + 1; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_acq_next
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= acq_next_pipe[stage-1];
      end

      assign acq_next_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_COUNT_W-1:0] count_next_pipe[PZL_CPR_ACQ_STAGE:PZL_CPR_WRITE_STAGE];

  assign count_next_pipe[PZL_CPR_ACQ_STAGE] = count_next_s11;

  generate
    for (stage = PZL_CPR_ACQ_STAGE + 1; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_count_next
      reg [PZL_CPR_COUNT_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= count_next_pipe[stage-1];
      end

      assign count_next_pipe[stage] = value;
    end
  endgenerate

  // s11: loop gain products
  wire [PZL_GAIN_MANT_W-1:0] kp_mant_s11 = gain_pipe[11][0+:PZL_GAIN_MANT_W];
  wire [PZL_GAIN_MANT_W-1:0] ki_mant_s11 = gain_pipe[11][PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_MANT_W];
  reg signed [PZL_CPR_TERM_W-1:0] kp_product_s12;
  reg signed [PZL_CPR_TERM_W-1:0] ki_product_s12;

  always @(posedge stage_clk[12]) begin
    kp_product_s12 <= error_s11 * $signed({1'b0, kp_mant_s11});
    ki_product_s12 <= error_s11 * $signed({1'b0, ki_mant_s11});
  end

  // s12: gain shifts, counter step
  wire [PZL_GAIN_SHIFT_W-1:0] kp_shift_s12 = gain_pipe[12][PZL_GAIN_MANT_W+:PZL_GAIN_SHIFT_W];
  wire [PZL_GAIN_SHIFT_W-1:0] ki_shift_s12 = gain_pipe[12][2*PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_SHIFT_W];
  wire signed [PZL_CPR_WIDE_W-1:0] kp_wide_s12 = {kp_product_s12, {PZL_CPR_GAIN_OFFSET{1'b0}}};
  wire signed [PZL_CPR_WIDE_W-1:0] ki_wide_s12 = {ki_product_s12, {PZL_CPR_GAIN_OFFSET{1'b0}}};
  // loop terms wrap modulo 2^32 like phase and frequency
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_CPR_WIDE_W-1:0] kp_shifted_s12 = kp_wide_s12 >>> kp_shift_s12;
  wire signed [PZL_CPR_WIDE_W-1:0] ki_shifted_s12 = ki_wide_s12 >>> ki_shift_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PZL_CPR_PHASE_W-1:0] kp_term_s13;
  reg [PZL_CPR_FREQ_W-1:0] ki_term_s13;

  always @(posedge stage_clk[13]) begin
    kp_term_s13 <= kp_shifted_s12[PZL_CPR_PHASE_W-1:0];
    ki_term_s13 <= ki_shifted_s12[PZL_CPR_FREQ_W-1:0];
  end

  // s13: integrator, proportional path
  reg [PZL_CPR_FREQ_W-1:0] freq_next_s14;
  reg [PZL_CPR_PHASE_W-1:0] phase_partial_s14;

  always @(posedge stage_clk[14]) begin
    freq_next_s14     <= freq_early_pipe[13] + ki_term_s13;
    phase_partial_s14 <= phase_pipe[13] + kp_term_s13;
  end

  // s14: phase update, write back
  wire [PZL_CPR_PHASE_W-1:0] phase_next_s14 = phase_partial_s14 + freq_next_s14;
  wire acq_next_s14 = acq_next_pipe[PZL_CPR_WRITE_STAGE];
  wire [PZL_CPR_COUNT_W-1:0] count_next_s14 = count_next_pipe[PZL_CPR_WRITE_STAGE];

  assign context_s14 = {
    w_q_s14,
    w_i_s14,
    y_q_s14,
    y_i_s14,
    count_next_s14,
    acq_next_s14,
    lock_s14,
    metric_s14,
    freq_next_s14,
    phase_next_s14
  };

  // readback rows, one cycle after the context write
  localparam ROW_W = PZL_CPR_FREQ_W + 2;

  reg [PZL_CPR_FREQ_W-1:0] freq_s15;
  reg                      lock_s15;
  reg                      acq_s15;

  always @(posedge stage_clk[PZL_CPR_READBACK_STAGE]) begin
    freq_s15 <= freq_next_s14;
    lock_s15 <= lock_s14 && !acq_next_s14;
    acq_s15  <= acq_next_s14;
  end

  genvar carrier;

  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_row
      localparam [SLOT_W-1:0] ROW_SLOT = carrier;

      wire             row_clk;
      reg  [ROW_W-1:0] row_q;

      pzl_clock_gate u_row_gate (
          .clk        (clk),
          .enable     (write_s15 && (slot_s15 == ROW_SLOT)),
          .test_enable(1'b0),
          .gated_clk  (row_clk)
      );

      always @(posedge row_clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q <= {ROW_W{1'b0}};
        end else begin
          row_q <= {acq_s15, lock_s15, freq_s15};
        end
      end

      assign freq_state[carrier*PZL_CPR_FREQ_W+:PZL_CPR_FREQ_W] = row_q[0+:PZL_CPR_FREQ_W];
      assign lock_state[carrier] = row_q[PZL_CPR_FREQ_W];
      assign acq_state[carrier] = row_q[PZL_CPR_FREQ_W+1];
    end
  endgenerate

endmodule
