module pzl_ted_loop (
    clk,
    rst_n,
    valid_s24,
    gains_s24,
    tpull_s24,
    ratio_s24,
    hop_s24,
    valid_s25,
    start_s25,
    slot_s25,
    u_s25,
    target_s25,
    ted_corr_valid,
    ted_corr_slot,
    ted_corr_value,
    ted_corr_target
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam GAINS_W = PZL_TED_GAINS_W;
  localparam GAIN_KP_MANT_LSB = 0;
  localparam GAIN_KP_SHIFT_LSB = GAIN_KP_MANT_LSB + PZL_GAIN_MANT_W;
  localparam GAIN_KI_MANT_LSB = GAIN_KP_SHIFT_LSB + PZL_GAIN_SHIFT_W;
  localparam GAIN_KI_SHIFT_LSB = GAIN_KI_MANT_LSB + PZL_GAIN_MANT_W;
  localparam PROP_W = PZL_TED_GAIN_PROD_W + PZL_TED_KP_LEFT;
  localparam INC_EXT_W = PZL_TED_GAIN_PROD_W + PZL_TED_KI_LEFT;
  localparam TRUNC_W = INC_EXT_W - 1;
  localparam INC_SUM_W = PZL_TED_CORR_W + 1;
  localparam CORR_SUM_W = PZL_TED_CORR_W + 1;
  localparam INTEG_Q30_W = PZL_TED_INTEG_W - PZL_TED_INTEG_FRAC;

  localparam [PZL_TED_CORR_W-1:0] CORR_MAX = {1'b0, {(PZL_TED_CORR_W - 1) {1'b1}}};
  localparam [PZL_TED_CORR_W-1:0] CORR_MIN = {1'b1, {(PZL_TED_CORR_W - 1) {1'b0}}};
  localparam [PZL_TED_INC_W-1:0] INC_MAX = {1'b0, {(PZL_TED_INC_W - 1) {1'b1}}};
  localparam [PZL_TED_INC_W-1:0] INC_MIN = {1'b1, {(PZL_TED_INC_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;

  input wire valid_s24;
  input wire [GAINS_W-1:0] gains_s24;
  input wire [PZL_TPULL_W-1:0] tpull_s24;
  input wire [PZL_TED_RATIO_W-1:0] ratio_s24;
  input wire hop_s24;
  input wire valid_s25;
  input wire start_s25;
  input wire [SLOT_W-1:0] slot_s25;
  input wire signed [PZL_TED_U_W-1:0] u_s25;
  input wire [PZL_SCNT_W-1:0] target_s25;

  output wire ted_corr_valid;
  output wire [SLOT_W-1:0] ted_corr_slot;
  output wire [PZL_STEP_W-1:0] ted_corr_value;
  output wire [PZL_SCNT_W-1:0] ted_corr_target;

  // gains scaled by the ratio, G <= 512 keeps both products within 17 bits
  localparam RATIO_PROD_W = PZL_GAIN_MANT_W + PZL_TED_RATIO_W;

  wire [PZL_GAIN_MANT_W-1:0] kp_mant_s24 = gains_s24[GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W];
  wire [PZL_GAIN_MANT_W-1:0] ki_mant_s24 = gains_s24[GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RATIO_PROD_W-1:0] kp_scaled_s24 = kp_mant_s24 * ratio_s24;
  wire [RATIO_PROD_W-1:0] ki_scaled_s24 = ki_mant_s24 * ratio_s24;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PZL_TED_SCALED_GAIN_W-1:0] kp_gain_s25;
  reg [PZL_GAIN_SHIFT_W-1:0] kp_shift_s25;
  reg [PZL_TED_SCALED_GAIN_W-1:0] ki_gain_s25;
  reg [PZL_GAIN_SHIFT_W-1:0] ki_shift_s25;
  reg [PZL_TPULL_W-1:0] tpull_s25;
  reg [PZL_TED_RATIO_W-1:0] hop_ratio_s25;

  wire clk_s25;

  pzl_clock_gate u_gate_s25 (
      .clk        (clk),
      .enable     (valid_s24),
      .test_enable(1'b0),
      .gated_clk  (clk_s25)
  );

  always @(posedge clk_s25) begin
    kp_gain_s25  <= kp_scaled_s24[PZL_TED_SCALED_GAIN_W-1:0];
    kp_shift_s25 <= gains_s24[GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W];
    ki_gain_s25  <= ki_scaled_s24[PZL_TED_SCALED_GAIN_W-1:0];
    ki_shift_s25 <= gains_s24[GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W];
    tpull_s25    <= tpull_s24;
    hop_ratio_s25 <= hop_s24 ? ratio_s24 : {PZL_TED_RATIO_W{1'b0}};
  end

  // gain products
  localparam GAIN_EXT_W = PZL_TED_GAIN_PROD_W - PZL_TED_SCALED_GAIN_W;

  wire signed [PZL_TED_GAIN_PROD_W-1:0] u_wide_s25 = {
    {(PZL_TED_GAIN_PROD_W - PZL_TED_U_W) {u_s25[PZL_TED_U_W-1]}}, u_s25
  };
  wire signed [PZL_TED_GAIN_PROD_W-1:0] kp_wide_s25 = {{GAIN_EXT_W{1'b0}}, kp_gain_s25};
  wire signed [PZL_TED_GAIN_PROD_W-1:0] ki_wide_s25 = {{GAIN_EXT_W{1'b0}}, ki_gain_s25};

  reg valid_s26;
  reg start_s26;
  reg [SLOT_W-1:0] slot_s26;
  reg signed [PZL_TED_GAIN_PROD_W-1:0] prop_prod_s26;
  reg signed [PZL_TED_GAIN_PROD_W-1:0] inc_prod_s26;
  reg [PZL_GAIN_SHIFT_W-1:0] kp_shift_s26;
  reg [PZL_GAIN_SHIFT_W-1:0] ki_shift_s26;
  reg [PZL_TPULL_W-1:0] tpull_s26;
  reg [PZL_SCNT_W-1:0] target_s26;
  reg [PZL_TED_RATIO_W-1:0] hop_ratio_s26;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s26 <= 1'b0;
    end else begin
      valid_s26 <= valid_s25;
    end
  end

  wire clk_s26;

  pzl_clock_gate u_gate_s26 (
      .clk        (clk),
      .enable     (valid_s25),
      .test_enable(1'b0),
      .gated_clk  (clk_s26)
  );

  always @(posedge clk_s26) begin
    start_s26     <= start_s25;
    slot_s26      <= slot_s25;
    prop_prod_s26 <= u_wide_s25 * kp_wide_s25;
    inc_prod_s26  <= u_wide_s25 * ki_wide_s25;
    kp_shift_s26  <= kp_shift_s25;
    ki_shift_s26  <= ki_shift_s25;
    tpull_s26     <= tpull_s25;
    target_s26    <= target_s25;
    hop_ratio_s26 <= hop_ratio_s25;
  end

  // gain shifts, the increment keeps one more bit for rounding
  wire signed [PROP_W-1:0] prop_ext_s26 = {prop_prod_s26, {PZL_TED_KP_LEFT{1'b0}}};
  wire signed [INC_EXT_W-1:0] inc_ext_s26 = {inc_prod_s26, {PZL_TED_KI_LEFT{1'b0}}};
  wire signed [PROP_W-1:0] prop_floor_s26 = prop_ext_s26 >>> kp_shift_s26;
  wire signed [INC_EXT_W-1:0] inc_shifted_s26 = inc_ext_s26 >>> ki_shift_s26;
  wire [TRUNC_W-1:0] inc_floor_s26 = inc_shifted_s26[INC_EXT_W-1:1];
  wire inc_half_s26 = inc_shifted_s26[0];

  wire prop_high_s26 = ~prop_floor_s26[PROP_W-1] & (|prop_floor_s26[PROP_W-2:PZL_TED_CORR_W-1]);
  wire prop_low_s26 = prop_floor_s26[PROP_W-1] & ~(&prop_floor_s26[PROP_W-2:PZL_TED_CORR_W-1]);
  wire inc_high_s26 = ~inc_floor_s26[TRUNC_W-1] & (|inc_floor_s26[TRUNC_W-2:PZL_TED_CORR_W-1]);
  wire inc_low_s26 = inc_floor_s26[TRUNC_W-1] & ~(&inc_floor_s26[TRUNC_W-2:PZL_TED_CORR_W-1]);

  reg valid_s27;
  reg start_s27;
  reg [SLOT_W-1:0] slot_s27;
  reg signed [PZL_TED_CORR_W-1:0] prop_s27;
  reg signed [PZL_TED_CORR_W-1:0] inc_floor_s27;
  reg inc_half_s27;
  reg [PZL_TPULL_W-1:0] tpull_s27;
  reg [PZL_SCNT_W-1:0] target_s27;
  reg [PZL_TED_RATIO_W-1:0] hop_ratio_s27;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s27 <= 1'b0;
    end else begin
      valid_s27 <= valid_s26;
    end
  end

  wire clk_s27;

  pzl_clock_gate u_gate_s27 (
      .clk        (clk),
      .enable     (valid_s26),
      .test_enable(1'b0),
      .gated_clk  (clk_s27)
  );

  always @(posedge clk_s27) begin
    start_s27     <= start_s26;
    slot_s27      <= slot_s26;
    prop_s27      <= prop_high_s26 ? CORR_MAX : (prop_low_s26 ? CORR_MIN : prop_floor_s26[PZL_TED_CORR_W-1:0]);
    inc_floor_s27 <= inc_high_s26 ? CORR_MAX : (inc_low_s26 ? CORR_MIN : inc_floor_s26[PZL_TED_CORR_W-1:0]);
    inc_half_s27  <= inc_half_s26;
    tpull_s27     <= tpull_s26;
    target_s27    <= target_s26;
    hop_ratio_s27 <= hop_ratio_s26;
  end

  // increment rounding
  wire signed [INC_SUM_W-1:0] inc_sum_s27 = {inc_floor_s27[PZL_TED_CORR_W-1], inc_floor_s27}
      + $signed({{(INC_SUM_W - 1) {1'b0}}, inc_half_s27});
  wire inc_high_s27 = ~inc_sum_s27[INC_SUM_W-1] & (|inc_sum_s27[INC_SUM_W-2:PZL_TED_INC_W-1]);
  wire inc_low_s27 = inc_sum_s27[INC_SUM_W-1] & ~(&inc_sum_s27[INC_SUM_W-2:PZL_TED_INC_W-1]);

  wire signed [PZL_TED_INTEG_W-1:0] limit_s27 = {1'b0, tpull_s27, {PZL_TED_INTEG_FRAC{1'b0}}};

  reg valid_s28;
  reg start_s28;
  reg [SLOT_W-1:0] slot_s28;
  reg signed [PZL_TED_CORR_W-1:0] prop_s28;
  reg signed [PZL_TED_INC_W-1:0] inc_s28;
  reg signed [PZL_TED_INTEG_W-1:0] limit_s28;
  reg signed [PZL_TED_INTEG_W-1:0] limit_neg_s28;
  reg [PZL_SCNT_W-1:0] target_s28;
  reg [PZL_TED_RATIO_W-1:0] hop_ratio_s28;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s28 <= 1'b0;
    end else begin
      valid_s28 <= valid_s27;
    end
  end

  wire clk_s28;

  pzl_clock_gate u_gate_s28 (
      .clk        (clk),
      .enable     (valid_s27),
      .test_enable(1'b0),
      .gated_clk  (clk_s28)
  );

  always @(posedge clk_s28) begin
    start_s28     <= start_s27;
    slot_s28      <= slot_s27;
    prop_s28      <= prop_s27;
    inc_s28       <= inc_high_s27 ? INC_MAX : (inc_low_s27 ? INC_MIN : inc_sum_s27[PZL_TED_INC_W-1:0]);
    limit_s28     <= limit_s27;
    limit_neg_s28 <= -limit_s27;
    target_s28    <= target_s27;
    hop_ratio_s28 <= hop_ratio_s27;
  end

  // integrator, read at s27 and written at s30
  wire [PZL_TED_INTEG_W-1:0] integ_read_s28;
  reg valid_s30;
  reg [SLOT_W-1:0] slot_s30;
  wire signed [PZL_TED_INTEG_W-1:0] integ_next_s30;

  pzl_ram_1r1w #(
      .WIDTH(PZL_TED_INTEG_W),
      .DEPTH(NUM_CARRIERS)
  ) u_integ_ram (
      .clk    (clk),
      .rd_en  (valid_s27),
      .rd_addr(slot_s27),
      .rd_data(integ_read_s28),
      .wr_en  (valid_s30),
      .wr_addr(slot_s30),
      .wr_data(integ_next_s30)
  );

  wire signed [PZL_TED_INTEG_W-1:0] integ_s28 = start_s28 ? {PZL_TED_INTEG_W{1'b0}} : integ_read_s28;
  wire signed [INTEG_Q30_W-1:0] integ_q30_s28 = integ_s28[PZL_TED_INTEG_W-1:PZL_TED_INTEG_FRAC];

  wire signed [PZL_TED_SUM_W-1:0] integ_sum_s28 = {
    {(PZL_TED_SUM_W - PZL_TED_INTEG_W) {integ_s28[PZL_TED_INTEG_W-1]}}, integ_s28
  } + {{(PZL_TED_SUM_W - PZL_TED_INC_W) {inc_s28[PZL_TED_INC_W-1]}}, inc_s28};

  // a hop adds G * 2^19, about STEP / 16, to each of its corrections
  localparam HOP_STEP_W = PZL_TED_RATIO_W + PZL_TED_HOP_SHIFT;

  wire signed [CORR_SUM_W-1:0] hop_step_s28 = {
    {(CORR_SUM_W - HOP_STEP_W) {1'b0}}, hop_ratio_s28, {PZL_TED_HOP_SHIFT{1'b0}}
  };
  wire signed [CORR_SUM_W-1:0] corr_sum_s28 = {prop_s28[PZL_TED_CORR_W-1], prop_s28}
      + {{(CORR_SUM_W - INTEG_Q30_W) {integ_q30_s28[INTEG_Q30_W-1]}}, integ_q30_s28} + hop_step_s28;
  wire corr_high_s28 = ~corr_sum_s28[CORR_SUM_W-1] & corr_sum_s28[CORR_SUM_W-2];
  wire corr_low_s28 = corr_sum_s28[CORR_SUM_W-1] & ~corr_sum_s28[CORR_SUM_W-2];

  // correction out
  reg valid_s29;
  reg [SLOT_W-1:0] slot_s29;
  reg [PZL_TED_CORR_W-1:0] corr_s29;
  reg [PZL_SCNT_W-1:0] target_s29;
  reg signed [PZL_TED_SUM_W-1:0] integ_sum_s29;
  reg signed [PZL_TED_INTEG_W-1:0] limit_s29;
  reg signed [PZL_TED_INTEG_W-1:0] limit_neg_s29;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s29 <= 1'b0;
      slot_s29  <= {SLOT_W{1'b0}};
    end else begin
      valid_s29 <= valid_s28;
      slot_s29  <= slot_s28;
    end
  end

  wire clk_s29;

  pzl_clock_gate u_gate_s29 (
      .clk        (clk),
      .enable     (valid_s28),
      .test_enable(1'b0),
      .gated_clk  (clk_s29)
  );

  always @(posedge clk_s29) begin
    corr_s29      <= corr_high_s28 ? CORR_MAX : (corr_low_s28 ? CORR_MIN : corr_sum_s28[PZL_TED_CORR_W-1:0]);
    target_s29    <= target_s28;
    integ_sum_s29 <= integ_sum_s28;
    limit_s29     <= limit_s28;
    limit_neg_s29 <= limit_neg_s28;
  end

  assign ted_corr_valid  = valid_s29;
  assign ted_corr_slot   = slot_s29;
  assign ted_corr_value  = corr_s29;
  assign ted_corr_target = target_s29;

  // integrator clip
  wire signed [PZL_TED_SUM_W-1:0] limit_wide_s29 = {
    {(PZL_TED_SUM_W - PZL_TED_INTEG_W) {limit_s29[PZL_TED_INTEG_W-1]}}, limit_s29
  };
  wire signed [PZL_TED_SUM_W-1:0] limit_neg_wide_s29 = {
    {(PZL_TED_SUM_W - PZL_TED_INTEG_W) {limit_neg_s29[PZL_TED_INTEG_W-1]}}, limit_neg_s29
  };

  reg integ_over_s30;
  reg integ_under_s30;
  reg signed [PZL_TED_INTEG_W-1:0] integ_sum_s30;
  reg signed [PZL_TED_INTEG_W-1:0] limit_s30;
  reg signed [PZL_TED_INTEG_W-1:0] limit_neg_s30;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s30 <= 1'b0;
      slot_s30  <= {SLOT_W{1'b0}};
    end else begin
      valid_s30 <= valid_s29;
      slot_s30  <= slot_s29;
    end
  end

  wire clk_s30;

  pzl_clock_gate u_gate_s30 (
      .clk        (clk),
      .enable     (valid_s29),
      .test_enable(1'b0),
      .gated_clk  (clk_s30)
  );

  always @(posedge clk_s30) begin
    integ_over_s30  <= integ_sum_s29 > limit_wide_s29;
    integ_under_s30 <= integ_sum_s29 < limit_neg_wide_s29;
    integ_sum_s30   <= integ_sum_s29[PZL_TED_INTEG_W-1:0];
    limit_s30       <= limit_s29;
    limit_neg_s30   <= limit_neg_s29;
  end

  assign integ_next_s30 = integ_over_s30 ? limit_s30 : (integ_under_s30 ? limit_neg_s30 : integ_sum_s30);

endmodule
