module pzl_demap_est #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            valid_d0,
    input  wire [$clog2(NUM_CARRIERS)-1:0] slot_d0,
    input  wire                            first_d0,
    input  wire                            restart_d0,
    input  wire [                    15:0] z_i_d0,
    input  wire [                    15:0] z_q_d0,
    input  wire [                    23:0] est_cfg_d0,
    input  wire [                    15:0] ka_factor_d0,
    input  wire [        NUM_CARRIERS-1:0] direct_restart,
    output wire [                    15:0] amplitude_d40,
    output wire [                     3:0] pairs_d40,
    output wire [                    17:0] gain_d44,
    output wire [                     4:0] exponent_d44,
    output wire [     16*NUM_CARRIERS-1:0] esn0
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);

  // stages of the scale path
  localparam RADICAND_STAGE = 5;
  localparam SQRT_IN_STAGE = RADICAND_STAGE + 2;
  localparam ROOT_STAGE = SQRT_IN_STAGE + PZL_DMP_SQRT_LAT;
  localparam AMP_STAGE = ROOT_STAGE + PZL_DMP_SQRT_LAT;
  localparam NOISE_STAGE = ROOT_STAGE + 1;
  localparam RECIP_IN_STAGE = ROOT_STAGE + 2;
  localparam RECIP_STAGE = RECIP_IN_STAGE + PZL_DMP_RECIP_LAT;
  localparam HOLD_STAGE = PZL_DMP_EST_STAGE - 1;
  localparam WRITE_STAGE = 10;
  localparam M2_LAST_STAGE = 5;
  localparam WEIGHT_LAST_STAGE = 8;

  localparam [PZL_DMP_COUNT_W-1:0] COUNT_MAX = {PZL_DMP_COUNT_W{1'b1}};
  localparam [PZL_DMP_P2_W-1:0] P2_MAX = {PZL_DMP_P2_W{1'b1}};
  localparam [PZL_DMP_RADICAND_W-2:0] X_MAX = {(PZL_DMP_RADICAND_W - 1) {1'b1}};
  localparam [PZL_DMP_ESN0_W-1:0] ESN0_MAX = {PZL_DMP_ESN0_W{1'b1}};
  localparam [PZL_DMP_RADICAND_W-1:0] RADICAND_MAX = {PZL_DMP_RADICAND_W{1'b1}};
  localparam HALF_W = PZL_DMP_RADICAND_W / 2;

  integer carrier;
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */

  // per-carrier state
  reg [   PZL_DMP_M2_W*NUM_CARRIERS-1:0] m2_state;
  reg [   PZL_DMP_M4_W*NUM_CARRIERS-1:0] m4_state;
  reg [PZL_DMP_COUNT_W*NUM_CARRIERS-1:0] count_state;
  reg [ PZL_DMP_GAIN_W*NUM_CARRIERS-1:0] hold_gain_state;
  reg [PZL_DMP_HOLD_EXP_W*NUM_CARRIERS-1:0] hold_exp_state;
  reg [ PZL_DMP_ESN0_W*NUM_CARRIERS-1:0] esn0_state;
  reg [ PZL_DMP_ROOT_W*NUM_CARRIERS-1:0] hold_amp_state;
  reg [ PZL_DMP_PAIR_W*NUM_CARRIERS-1:0] hold_pairs_state;

  // valid and slot through the whole unit
  reg [HOLD_STAGE:1] valid_pipe;
  reg [SLOT_W-1:0]   slot_pipe[1:HOLD_STAGE];
  reg                first_pipe[1:HOLD_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {HOLD_STAGE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[HOLD_STAGE-1:1], valid_d0};
    end
  end

  always @(posedge clk) begin : loop_block_1
    integer stage;
    slot_pipe[1]  <= slot_d0;
    first_pipe[1] <= first_d0;
    for (stage = 2; stage <= HOLD_STAGE; stage = stage + 1) begin
      slot_pipe[stage]  <= slot_pipe[stage-1];
      first_pipe[stage] <= first_pipe[stage-1];
    end
  end

  // d0: read the averages, a restart empties them
  reg [PZL_DMP_ENERGY_W-2:0] square_i_d1;
  reg [PZL_DMP_ENERGY_W-2:0] square_q_d1;
  reg [    PZL_DMP_M2_W-1:0] m2_d1;
  reg [    PZL_DMP_M4_W-1:0] m4_d1;
  reg [ PZL_DMP_COUNT_W-1:0] count_d1;
  reg [ PZL_EST_SHIFT_W-1:0] shift_d1;
  reg [ PZL_EST_FLOOR_W-1:0] floor_d1;
  reg [ PZL_EST_M2MIN_W-1:0] m2_min_d1;
  reg [ PZL_DMP_CONST_W-1:0] ka_factor_d1;

  wire signed [PZL_DATA_W-1:0] z_i_signed_d0 = z_i_d0;
  wire signed [PZL_DATA_W-1:0] z_q_signed_d0 = z_q_d0;
  // a square is never negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_DMP_ENERGY_W-1:0] square_i_d0 = z_i_signed_d0 * z_i_signed_d0;
  wire signed [PZL_DMP_ENERGY_W-1:0] square_q_d0 = z_q_signed_d0 * z_q_signed_d0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (valid_d0) begin
      square_i_d1 <= square_i_d0[PZL_DMP_ENERGY_W-2:0];
      square_q_d1 <= square_q_d0[PZL_DMP_ENERGY_W-2:0];
      m2_d1       <= m2_state[slot_d0*PZL_DMP_M2_W+:PZL_DMP_M2_W];
      m4_d1       <= m4_state[slot_d0*PZL_DMP_M4_W+:PZL_DMP_M4_W];
      count_d1    <= restart_d0 ? {PZL_DMP_COUNT_W{1'b0}} : count_state[slot_d0*PZL_DMP_COUNT_W+:PZL_DMP_COUNT_W];
      shift_d1    <= est_cfg_d0[PZL_EST_SHIFT_LSB+:PZL_EST_SHIFT_W];
      floor_d1    <= est_cfg_d0[PZL_EST_FLOOR_LSB+:PZL_EST_FLOOR_W];
      m2_min_d1   <= est_cfg_d0[PZL_EST_M2MIN_LSB+:PZL_EST_M2MIN_W];
      ka_factor_d1 <= ka_factor_d0;
    end
  end

  // d1: energy, weight, hold decision, normalization
  function [PZL_EST_SHIFT_W-1:0] bit_length;
    input [PZL_DMP_COUNT_W-1:0] value;
    integer bit_index;
    integer bit_count;
    begin
      bit_length = {PZL_EST_SHIFT_W{1'b0}};
      for (bit_index = 0; bit_index < PZL_DMP_COUNT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_count = bit_index + 1;
          bit_length = bit_count[PZL_EST_SHIFT_W-1:0];
        end
      end
    end
  endfunction

  function [PZL_DMP_PAIR_W-1:0] zero_pairs;
    input [PZL_DMP_NORM_W-1:0] value;
    integer bit_index;
    integer bit_count;
    begin
      zero_pairs = PZL_DMP_MAX_PAIRS;
      for (bit_index = 0; bit_index < PZL_DMP_MAX_PAIRS; bit_index = bit_index + 1) begin
        if (value[2*bit_index+:2] != 2'b00) begin
          bit_count = PZL_DMP_MAX_PAIRS - 1 - bit_index;
          zero_pairs = bit_count[PZL_DMP_PAIR_W-1:0];
        end
      end
    end
  endfunction

  wire [PZL_EST_SHIFT_W-1:0] count_bits_d1 = bit_length(count_d1);

  reg  [PZL_DMP_ENERGY_W-1:0] energy_d2;
  reg  [ PZL_EST_SHIFT_W-1:0] weight_d2;
  reg  [  PZL_DMP_PAIR_W-1:0] pairs_d2;
  reg  [    PZL_DMP_M2_W-1:0] m2_d2;
  reg  [    PZL_DMP_M4_W-1:0] m4_d2;
  reg                         use_estimate_pipe[2:HOLD_STAGE];
  reg  [  PZL_DMP_PAIR_W-1:0] pairs_pipe[3:RECIP_STAGE + 1];
  reg  [ PZL_EST_FLOOR_W-1:0] floor_d2;
  reg  [ PZL_EST_FLOOR_W-1:0] floor_d3;
  reg  [ PZL_DMP_COUNT_W-1:0] count_pipe[2:WRITE_STAGE];
  reg  [ PZL_EST_SHIFT_W-1:0] weight_pipe[3:WEIGHT_LAST_STAGE];
  reg  [ PZL_DMP_CONST_W-1:0] ka_factor_pipe[2:RADICAND_STAGE];

  always @(posedge clk) begin : loop_block_2
    integer stage;
    energy_d2 <= square_i_d1 + square_q_d1;
    weight_d2 <= (count_bits_d1 < shift_d1) ? count_bits_d1 : shift_d1;
    pairs_d2  <= zero_pairs({1'b0, m2_d1});
    m2_d2     <= m2_d1;
    m4_d2     <= m4_d1;
    floor_d2  <= floor_d1;
    floor_d3  <= floor_d2;
    use_estimate_pipe[2] <= (count_d1 >= PZL_DMP_VALID_COUNT) && (m2_d1 >= {1'b0, m2_min_d1, {PZL_DMP_AVG_FRAC{1'b0}}});
    count_pipe[2] <= (count_d1 == COUNT_MAX) ? COUNT_MAX : count_d1 + 1'b1;
    for (stage = 3; stage <= HOLD_STAGE; stage = stage + 1) begin
      use_estimate_pipe[stage] <= use_estimate_pipe[stage-1];
    end
    for (stage = 3; stage <= WRITE_STAGE; stage = stage + 1) begin
      count_pipe[stage] <= count_pipe[stage-1];
    end
    weight_pipe[3] <= weight_d2;
    ka_factor_pipe[2] <= ka_factor_d1;
    for (stage = 3; stage <= RADICAND_STAGE; stage = stage + 1) begin
      ka_factor_pipe[stage] <= ka_factor_pipe[stage-1];
    end
    for (stage = 4; stage <= WEIGHT_LAST_STAGE; stage = stage + 1) begin
      weight_pipe[stage] <= weight_pipe[stage-1];
    end
    pairs_pipe[3] <= pairs_d2;
    for (stage = 4; stage <= RECIP_STAGE + 1; stage = stage + 1) begin
      pairs_pipe[stage] <= pairs_pipe[stage-1];
    end
  end

  // d2: clamp p2, first difference, normalized mantissa and M4 term
  localparam NORM4_W = PZL_DMP_M4_W + 4 * PZL_DMP_MAX_PAIRS;
  localparam DIFF2_W = PZL_DMP_M2_W + 2;
  localparam DIFF4_W = PZL_DMP_M4_W + 2;
  localparam LOW4_W = DIFF4_W / 2;
  localparam HIGH4_W = DIFF4_W - LOW4_W;
  localparam M4_HIGH_W = PZL_DMP_M4_W - LOW4_W;

  wire [PZL_DMP_P2_W-1:0] p2_d2 = energy_d2[PZL_DMP_ENERGY_W-1] ? P2_MAX
                                 : energy_d2[PZL_DMP_P2_SHIFT+:PZL_DMP_P2_W];
  // truncated below the mantissa and below X
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_DMP_NORM_W-1:0] m2_normalized_d2 = {1'b0, m2_d2} << (2 * pairs_d2);
  wire [NORM4_W-1:0] m4_normalized_d2 = {{(NORM4_W - PZL_DMP_M4_W) {1'b0}}, m4_d2} << (4 * pairs_d2);
  /* verilator lint_on UNUSEDSIGNAL */
  wire x_overflow_d2 = |m4_normalized_d2[NORM4_W-1:PZL_DMP_RADICAND_W-1+PZL_DMP_X_SHIFT];

  reg  [            PZL_DMP_P2_W-1:0] p2_d3;
  reg  signed [          DIFF2_W-1:0] m2_difference_d3;
  reg  [          PZL_DMP_MANT_W-1:0] mantissa_d3;
  reg  [      PZL_DMP_RADICAND_W-2:0] x_d3;
  reg  [            PZL_DMP_M2_W-1:0] m2_pipe[3:M2_LAST_STAGE];
  reg  [            PZL_DMP_M4_W-1:0] m4_pipe[3:WRITE_STAGE];

  always @(posedge clk) begin : loop_block_3
    integer stage;
    p2_d3            <= p2_d2;
    m2_difference_d3 <= $signed({2'b00, p2_d2, {PZL_DMP_AVG_FRAC{1'b0}}}) - $signed({2'b00, m2_d2});
    mantissa_d3      <= m2_normalized_d2[PZL_DMP_MANT_LSB+:PZL_DMP_MANT_W];
    x_d3             <= x_overflow_d2 ? X_MAX : m4_normalized_d2[PZL_DMP_X_SHIFT+:PZL_DMP_RADICAND_W-1];
    m2_pipe[3]       <= m2_d2;
    m4_pipe[3]       <= m4_d2;
    for (stage = 4; stage <= M2_LAST_STAGE; stage = stage + 1) begin
      m2_pipe[stage] <= m2_pipe[stage-1];
    end
    for (stage = 4; stage <= WRITE_STAGE; stage = stage + 1) begin
      m4_pipe[stage] <= m4_pipe[stage-1];
    end
  end

  // half of the weight step, so that the averages round instead of drifting down
  function [DIFF4_W-1:0] half_step;
    input [PZL_EST_SHIFT_W-1:0] weight;
    begin
      half_step = (weight == {PZL_EST_SHIFT_W{1'b0}}) ? {DIFF4_W{1'b0}}
                  : ({{(DIFF4_W - 1) {1'b0}}, 1'b1} << (weight - 1'b1));
    end
  endfunction

  // d3: rounded first difference, p4, mantissa square, noise floor
  wire [PZL_DMP_P4_W-1:0] p4_d3 = p2_d3 * p2_d3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF4_W-1:0] half_step_d3 = half_step(weight_pipe[3]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PZL_DMP_MANT_W-1:0] floor_shifted_d3 = mantissa_d3 >> floor_d3;

  reg  [           PZL_DMP_P4_W-1:0] p4_d4;
  reg  signed [         DIFF2_W-1:0] m2_rounded_d4;
  reg  [       2*PZL_DMP_MANT_W-1:0] mantissa_square_d4;
  reg  [         PZL_DMP_MANT_W-1:0] mantissa_pipe[4:ROOT_STAGE];
  reg  [         PZL_DMP_MANT_W-1:0] noise_floor_pipe[4:ROOT_STAGE];
  reg  [     PZL_DMP_RADICAND_W-2:0] x_d4;

  always @(posedge clk) begin : loop_block_4
    integer stage;
    p4_d4               <= p4_d3;
    m2_rounded_d4       <= m2_difference_d3 + $signed(half_step_d3[DIFF2_W-1:0]);
    mantissa_square_d4  <= mantissa_d3 * mantissa_d3;
    x_d4                <= x_d3;
    mantissa_pipe[4]    <= mantissa_d3;
    noise_floor_pipe[4] <= (floor_shifted_d3 == {PZL_DMP_MANT_W{1'b0}}) ? {{(PZL_DMP_MANT_W - 1) {1'b0}}, 1'b1}
                                                                         : floor_shifted_d3;
    for (stage = 5; stage <= ROOT_STAGE; stage = stage + 1) begin
      mantissa_pipe[stage]    <= mantissa_pipe[stage-1];
      noise_floor_pipe[stage] <= noise_floor_pipe[stage-1];
    end
  end

  // d4: weighted step of M2, low half of the second difference, radicand clamped at zero
  // the 40-bit difference, rounding and sum of M4 each take two stages, low half
  // first, to keep one 32-bit add per stage
  wire [DIFF4_W-1:0] m4_target_d4 = {2'b00, p4_d4, {PZL_DMP_M4_FRAC{1'b0}}};
  wire [DIFF4_W-1:0] m4_current_d4 = {2'b00, m4_pipe[4]};
  wire [LOW4_W:0] m4_low_difference_d4 = {1'b0, m4_target_d4[LOW4_W-1:0]} - {1'b0, m4_current_d4[LOW4_W-1:0]};
  wire signed [PZL_DMP_RADICAND_W-1:0] radicand_signed_d4 =
      $signed({1'b0, mantissa_square_d4, 1'b0}) - $signed({1'b0, x_d4});

  // a step never leaves the range of the average
  /* verilator lint_off UNUSEDSIGNAL */
  reg  signed [           DIFF2_W-1:0] m2_step_d5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [            LOW4_W-1:0] m4_low_difference_d5;
  reg                                  m4_borrow_d5;
  reg         [           HIGH4_W-1:0] m4_target_high_d5;
  reg         [           HIGH4_W-1:0] m4_current_high_d5;
  reg         [PZL_DMP_RADICAND_W-2:0] radicand_d5;

  always @(posedge clk) begin
    m2_step_d5           <= m2_rounded_d4 >>> weight_pipe[4];
    m4_low_difference_d5 <= m4_low_difference_d4[LOW4_W-1:0];
    m4_borrow_d5         <= m4_low_difference_d4[LOW4_W];
    m4_target_high_d5    <= m4_target_d4[DIFF4_W-1:LOW4_W];
    m4_current_high_d5   <= m4_current_d4[DIFF4_W-1:LOW4_W];
    radicand_d5          <= radicand_signed_d4[PZL_DMP_RADICAND_W-1] ? {(PZL_DMP_RADICAND_W - 1) {1'b0}}
                                                                     : radicand_signed_d4[PZL_DMP_RADICAND_W-2:0];
  end

  // d4: mantissa above the noise floor, compared with the root in d23
  reg signed [PZL_DMP_MANT_W+1:0] floor_margin_pipe[5:ROOT_STAGE];

  always @(posedge clk) begin : loop_block_margin
    integer stage;
    floor_margin_pipe[5] <= $signed({2'b00, mantissa_pipe[4]}) - $signed({2'b00, noise_floor_pipe[4]});
    for (stage = 6; stage <= ROOT_STAGE; stage = stage + 1) begin
      floor_margin_pipe[stage] <= floor_margin_pipe[stage-1];
    end
  end

  // d5: radicand times 1 / (2 - k_a) in two partial products
  reg [PZL_DMP_RADICAND_W-2:0] radicand_high_product_d6;
  // the low 14 bits fall below the result
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PZL_DMP_RADICAND_W-1:0] radicand_low_product_d6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    radicand_high_product_d6 <= radicand_d5[PZL_DMP_RADICAND_W-2:HALF_W] * ka_factor_pipe[RADICAND_STAGE];
    radicand_low_product_d6  <= radicand_d5[HALF_W-1:0] * ka_factor_pipe[RADICAND_STAGE];
  end

  // d6: sum of the partial products above 2^14, saturated to 32 bits
  wire [PZL_DMP_RADICAND_W-1:0] radicand_upper_d6 =
      {1'b0, radicand_high_product_d6} + {{HALF_W{1'b0}}, radicand_low_product_d6[PZL_DMP_RADICAND_W-1:HALF_W]};
  wire radicand_overflow_d6 = |radicand_upper_d6[PZL_DMP_RADICAND_W-1:PZL_DMP_RADICAND_W-2];

  reg [PZL_DMP_RADICAND_W-1:0] radicand_d7;

  always @(posedge clk) begin
    radicand_d7 <= radicand_overflow_d6 ? RADICAND_MAX
                   : {radicand_upper_d6[PZL_DMP_RADICAND_W-3:0],
                      radicand_low_product_d6[HALF_W-1:PZL_DMP_KA_SHIFT]};
  end

  // d5: new M2, high half of the second difference
  reg [PZL_DMP_M2_W-1:0] m2_next_pipe[6:WRITE_STAGE];
  reg [     DIFF4_W-1:0] m4_difference_d6;

  always @(posedge clk) begin : loop_block_5
    integer stage;
    m2_next_pipe[6]  <= m2_pipe[5] + m2_step_d5[PZL_DMP_M2_W-1:0];
    m4_difference_d6 <= {m4_target_high_d5 - m4_current_high_d5 - {{(HIGH4_W - 1) {1'b0}}, m4_borrow_d5},
                         m4_low_difference_d5};
    for (stage = 7; stage <= WRITE_STAGE; stage = stage + 1) begin
      m2_next_pipe[stage] <= m2_next_pipe[stage-1];
    end
  end

  // d6: rounding of the low half, where the half step of at most 2^14 lies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF4_W-1:0] half_step_d6 = half_step(weight_pipe[6]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOW4_W:0] m4_low_rounded_d6 = {1'b0, m4_difference_d6[LOW4_W-1:0]} + {1'b0, half_step_d6[LOW4_W-1:0]};

  reg [ LOW4_W-1:0] m4_low_rounded_d7;
  reg               m4_round_carry_d7;
  reg [HIGH4_W-1:0] m4_difference_high_d7;

  always @(posedge clk) begin
    m4_low_rounded_d7     <= m4_low_rounded_d6[LOW4_W-1:0];
    m4_round_carry_d7     <= m4_low_rounded_d6[LOW4_W];
    m4_difference_high_d7 <= m4_difference_d6[DIFF4_W-1:LOW4_W];
  end

  // d7: rounding of the high half
  reg signed [DIFF4_W-1:0] m4_rounded_d8;

  always @(posedge clk) begin
    m4_rounded_d8 <= {m4_difference_high_d7 + {{(HIGH4_W - 1) {1'b0}}, m4_round_carry_d7}, m4_low_rounded_d7};
  end

  // d8: weighted step of M4
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [DIFF4_W-1:0] m4_step_d9;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    m4_step_d9 <= m4_rounded_d8 >>> weight_pipe[8];
  end

  // d9: low half of the new M4
  wire [LOW4_W:0] m4_low_next_d9 = {1'b0, m4_pipe[9][LOW4_W-1:0]} + {1'b0, m4_step_d9[LOW4_W-1:0]};

  reg [   LOW4_W-1:0] m4_low_next_d10;
  reg                 m4_sum_carry_d10;
  reg [M4_HIGH_W-1:0] m4_step_high_d10;

  always @(posedge clk) begin
    m4_low_next_d10  <= m4_low_next_d9[LOW4_W-1:0];
    m4_sum_carry_d10 <= m4_low_next_d9[LOW4_W];
    m4_step_high_d10 <= m4_step_d9[PZL_DMP_M4_W-1:LOW4_W];
  end

  // d10: high half of the new M4, write back
  wire [M4_HIGH_W-1:0] m4_high_next_d10 =
      m4_pipe[10][PZL_DMP_M4_W-1:LOW4_W] + m4_step_high_d10 + {{(M4_HIGH_W - 1) {1'b0}}, m4_sum_carry_d10};
  wire [PZL_DMP_M4_W-1:0] m4_next_d10 = {m4_high_next_d10, m4_low_next_d10};
  wire write_d10 = valid_pipe[WRITE_STAGE];
  wire [SLOT_W-1:0] slot_d10 = slot_pipe[WRITE_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_state    <= {(PZL_DMP_M2_W * NUM_CARRIERS) {1'b0}};
      m4_state    <= {(PZL_DMP_M4_W * NUM_CARRIERS) {1'b0}};
      count_state <= {(PZL_DMP_COUNT_W * NUM_CARRIERS) {1'b0}};
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        if (write_d10 && (slot_d10 == carrier[SLOT_W-1:0])) begin
          m2_state[carrier*PZL_DMP_M2_W+:PZL_DMP_M2_W]          <= m2_next_pipe[WRITE_STAGE];
          m4_state[carrier*PZL_DMP_M4_W+:PZL_DMP_M4_W]          <= m4_next_d10;
          count_state[carrier*PZL_DMP_COUNT_W+:PZL_DMP_COUNT_W] <= count_pipe[WRITE_STAGE];
        end else if (direct_restart[carrier]) begin
          count_state[carrier*PZL_DMP_COUNT_W+:PZL_DMP_COUNT_W] <= {PZL_DMP_COUNT_W{1'b0}};
        end
      end
    end
  end

  // signal power
  wire                      root_valid;
  wire [PZL_DMP_ROOT_W-1:0] signal_root;

  pzl_sqrt #(
      .W(PZL_DMP_ROOT_W)
  ) u_signal_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_pipe[SQRT_IN_STAGE]),
      .in_value (radicand_d7),
      .out_valid(root_valid),
      .out_root (signal_root)
  );

  // amplitude
  // the token valid travels in valid_pipe
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      amplitude_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PZL_DMP_ROOT_W-1:0] amplitude;

  pzl_sqrt #(
      .W(PZL_DMP_ROOT_W)
  ) u_amplitude_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (root_valid),
      .in_value ({1'b0, signal_root, {PZL_DMP_AMP_SHIFT{1'b0}}}),
      .out_valid(amplitude_valid),
      .out_root (amplitude)
  );

  // d23: noise power, floored
  // m - S exceeds the floor exactly when S is below m - floor, so the compare
  // runs beside the subtraction instead of after it
  wire [PZL_DMP_MANT_W-1:0] noise_difference_d23 = mantissa_pipe[ROOT_STAGE] - signal_root[PZL_DMP_MANT_W-1:0];
  wire above_floor_d23 = $signed({2'b00, signal_root})
                         < $signed({floor_margin_pipe[ROOT_STAGE][PZL_DMP_MANT_W+1], floor_margin_pipe[ROOT_STAGE]});

  reg [PZL_DMP_MANT_W-1:0] noise_d24;
  reg [PZL_DMP_ROOT_W-1:0] signal_pipe[NOISE_STAGE:RECIP_STAGE];

  always @(posedge clk) begin : loop_block_6
    integer stage;
    noise_d24 <= above_floor_d23 ? noise_difference_d23 : noise_floor_pipe[ROOT_STAGE];
    signal_pipe[NOISE_STAGE] <= signal_root;
    for (stage = NOISE_STAGE + 1; stage <= RECIP_STAGE; stage = stage + 1) begin
      signal_pipe[stage] <= signal_pipe[stage-1];
    end
  end

  // d24: normalize the noise power for the reciprocal
  function [PZL_DMP_EXP_W-1:0] leading_zeros;
    input [PZL_DMP_ROOT_W-1:0] value;
    integer bit_index;
    integer bit_count;
    begin
      leading_zeros = {PZL_DMP_EXP_W{1'b1}};
      for (bit_index = 0; bit_index < PZL_DMP_ROOT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_count = PZL_DMP_ROOT_W - 1 - bit_index;
          leading_zeros = bit_count[PZL_DMP_EXP_W-1:0];
        end
      end
    end
  endfunction

  wire [PZL_DMP_EXP_W-1:0] noise_exponent_d24 = leading_zeros({1'b0, noise_d24});

  reg [PZL_DMP_ROOT_W-1:0] noise_normalized_d25;
  reg [PZL_DMP_EXP_W-1:0]  noise_exponent_pipe[RECIP_IN_STAGE:RECIP_STAGE + 1];

  always @(posedge clk) begin : loop_block_7
    integer stage;
    noise_normalized_d25 <= {1'b0, noise_d24} << noise_exponent_d24;
    noise_exponent_pipe[RECIP_IN_STAGE] <= noise_exponent_d24;
    for (stage = RECIP_IN_STAGE + 1; stage <= RECIP_STAGE + 1; stage = stage + 1) begin
      noise_exponent_pipe[stage] <= noise_exponent_pipe[stage-1];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire                      reciprocal_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PZL_DMP_ROOT_W-1:0] reciprocal;

  pzl_recip #(
      .W(PZL_DMP_ROOT_W)
  ) u_noise_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_pipe[RECIP_IN_STAGE]),
      .in_divisor  (noise_normalized_d25),
      .out_valid   (reciprocal_valid),
      .out_quotient(reciprocal)
  );

  // d39: held amplitude for the 16-APSK ring terms
  wire              amp_write_d39 = valid_pipe[AMP_STAGE];
  wire [SLOT_W-1:0] slot_d39 = slot_pipe[AMP_STAGE];
  wire [PZL_DMP_ROOT_W-1:0] held_amp_d39 = first_pipe[AMP_STAGE] ? PZL_DMP_AMP_DEFAULT
      : hold_amp_state[slot_d39*PZL_DMP_ROOT_W+:PZL_DMP_ROOT_W];
  wire [PZL_DMP_PAIR_W-1:0] held_pairs_d39 = first_pipe[AMP_STAGE] ? PZL_DMP_PAIRS_DEFAULT
      : hold_pairs_state[slot_d39*PZL_DMP_PAIR_W+:PZL_DMP_PAIR_W];
  wire [PZL_DMP_ROOT_W-1:0] used_amp_d39 = use_estimate_pipe[AMP_STAGE] ? amplitude : held_amp_d39;
  wire [PZL_DMP_PAIR_W-1:0] used_pairs_d39 = use_estimate_pipe[AMP_STAGE] ? pairs_pipe[AMP_STAGE] : held_pairs_d39;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_amp_state   <= {(PZL_DMP_ROOT_W * NUM_CARRIERS) {1'b0}};
      hold_pairs_state <= {(PZL_DMP_PAIR_W * NUM_CARRIERS) {1'b0}};
    end else if (amp_write_d39) begin
      hold_amp_state[slot_d39*PZL_DMP_ROOT_W+:PZL_DMP_ROOT_W]   <= used_amp_d39;
      hold_pairs_state[slot_d39*PZL_DMP_PAIR_W+:PZL_DMP_PAIR_W] <= used_pairs_d39;
    end
  end

  reg [PZL_DMP_ROOT_W-1:0] amplitude_q;
  reg [PZL_DMP_PAIR_W-1:0] pairs_q;

  always @(posedge clk) begin
    amplitude_q <= used_amp_d39;
    pairs_q     <= used_pairs_d39;
  end

  assign amplitude_d40 = amplitude_q;
  assign pairs_d40     = pairs_q;

  // amplitude waits for the reciprocal
  reg [PZL_DMP_ROOT_W-1:0] amplitude_pipe[AMP_STAGE + 1:RECIP_STAGE];

  always @(posedge clk) begin : loop_block_8
    integer stage;
    amplitude_pipe[AMP_STAGE+1] <= amplitude;
    for (stage = AMP_STAGE + 2; stage <= RECIP_STAGE; stage = stage + 1) begin
      amplitude_pipe[stage] <= amplitude_pipe[stage-1];
    end
  end

  // d41: gain and Es/N0 products
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*PZL_DMP_ROOT_W-1:0] gain_product_d42;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*PZL_DMP_ROOT_W-1:0] esn0_product_d42;

  always @(posedge clk) begin
    gain_product_d42 <= amplitude_pipe[RECIP_STAGE] * reciprocal;
    esn0_product_d42 <= signal_pipe[RECIP_STAGE] * reciprocal;
  end

  // d42: gain mantissa, exponent, Es/N0
  wire [PZL_DMP_EXP_W-1:0] noise_exponent_d42 = noise_exponent_pipe[RECIP_STAGE+1];
  wire [2*PZL_DMP_ROOT_W-1:0] esn0_shifted_d42 = esn0_product_d42 >> (PZL_DMP_ESN0_SHIFT - noise_exponent_d42);

  reg [    PZL_DMP_GAIN_W-1:0] gain_d43;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_d43;
  reg [    PZL_DMP_ESN0_W-1:0] esn0_d43;

  always @(posedge clk) begin
    gain_d43     <= gain_product_d42[PZL_DMP_GAIN_SHIFT+:PZL_DMP_GAIN_W];
    exponent_d43 <= pairs_pipe[RECIP_STAGE+1] + noise_exponent_d42;
    esn0_d43     <= (|esn0_shifted_d42[2*PZL_DMP_ROOT_W-1:PZL_DMP_ESN0_W]) ? ESN0_MAX : esn0_shifted_d42[PZL_DMP_ESN0_W-1:0];
  end

  // d43: held scale
  wire             hold_write_d43 = valid_pipe[HOLD_STAGE];
  wire [SLOT_W-1:0] slot_d43 = slot_pipe[HOLD_STAGE];
  wire             first_d43 = first_pipe[HOLD_STAGE];
  wire             use_estimate_d43 = use_estimate_pipe[HOLD_STAGE];
  wire [    PZL_DMP_GAIN_W-1:0] held_gain_d43 = first_d43 ? PZL_DMP_GAIN_DEFAULT
      : hold_gain_state[slot_d43*PZL_DMP_GAIN_W+:PZL_DMP_GAIN_W];
  wire [PZL_DMP_HOLD_EXP_W-1:0] held_exponent_d43 = first_d43 ? PZL_DMP_EXP_DEFAULT
      : hold_exp_state[slot_d43*PZL_DMP_HOLD_EXP_W+:PZL_DMP_HOLD_EXP_W];
  wire [    PZL_DMP_ESN0_W-1:0] held_esn0_d43 = first_d43 ? PZL_DMP_ESN0_DEFAULT
      : esn0_state[slot_d43*PZL_DMP_ESN0_W+:PZL_DMP_ESN0_W];
  wire [    PZL_DMP_GAIN_W-1:0] used_gain_d43 = use_estimate_d43 ? gain_d43 : held_gain_d43;
  wire [PZL_DMP_HOLD_EXP_W-1:0] used_exponent_d43 = use_estimate_d43 ? exponent_d43 : held_exponent_d43;
  wire [    PZL_DMP_ESN0_W-1:0] used_esn0_d43 = use_estimate_d43 ? esn0_d43 : held_esn0_d43;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_gain_state <= {(PZL_DMP_GAIN_W * NUM_CARRIERS) {1'b0}};
      hold_exp_state  <= {(PZL_DMP_HOLD_EXP_W * NUM_CARRIERS) {1'b0}};
      esn0_state      <= {(PZL_DMP_ESN0_W * NUM_CARRIERS) {1'b0}};
    end else if (hold_write_d43) begin
      hold_gain_state[slot_d43*PZL_DMP_GAIN_W+:PZL_DMP_GAIN_W]         <= used_gain_d43;
      hold_exp_state[slot_d43*PZL_DMP_HOLD_EXP_W+:PZL_DMP_HOLD_EXP_W] <= used_exponent_d43;
      esn0_state[slot_d43*PZL_DMP_ESN0_W+:PZL_DMP_ESN0_W]             <= used_esn0_d43;
    end
  end

  reg [    PZL_DMP_GAIN_W-1:0] gain_q;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_q;

  always @(posedge clk) begin
    gain_q     <= used_gain_d43;
    exponent_q <= used_exponent_d43;
  end

  assign gain_d44     = gain_q;
  assign exponent_d44 = exponent_q;
  assign esn0         = esn0_state;

endmodule
