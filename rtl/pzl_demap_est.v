module pzl_demap_est #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            valid_d0,
    input  wire [                     3:0] floor_d0,
    input  wire [                    15:0] m2_min_d0,
    input  wire [                    15:0] ka_factor_d0,
    input  wire [                    24:0] m2_d1,
    input  wire [                    37:0] m4_d1,
    input  wire [                    14:0] count_d1,
    input  wire [$clog2(NUM_CARRIERS)-1:0] slot_d38,
    input  wire                            first_d39,
    input  wire [$clog2(NUM_CARRIERS)-1:0] slot_d42,
    input  wire                            first_d43,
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
  localparam FLOOR_STAGE = ROOT_STAGE - 2;
  localparam AMP_STAGE = PZL_DMP_AMP_STAGE;
  localparam NOISE_STAGE = ROOT_STAGE + 1;
  localparam RECIP_IN_STAGE = ROOT_STAGE + 2;
  localparam RECIP_STAGE = RECIP_IN_STAGE + PZL_DMP_RECIP_LAT;
  localparam HOLD_STAGE = PZL_DMP_HOLD_STAGE;

  localparam [PZL_DMP_RADICAND_W-2:0] X_MAX = {(PZL_DMP_RADICAND_W - 1) {1'b1}};
  localparam [PZL_DMP_ESN0_W-1:0] ESN0_MAX = {PZL_DMP_ESN0_W{1'b1}};
  localparam [PZL_DMP_RADICAND_W-1:0] RADICAND_MAX = {PZL_DMP_RADICAND_W{1'b1}};
  localparam HALF_W = PZL_DMP_RADICAND_W / 2;

  reg [HOLD_STAGE:1] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {HOLD_STAGE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[HOLD_STAGE-1:1], valid_d0};
    end
  end

  // one clock gate per stage bank, opened by the token that enters the stage
  wire [HOLD_STAGE+1:1] stage_load = {valid_pipe, valid_d0};
  wire [HOLD_STAGE+1:1] stage_clk;

  genvar stage;

  generate
    for (stage = 1; stage <= HOLD_STAGE + 1; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  // d0: estimator fields
  reg [PZL_EST_FLOOR_W-1:0] floor_d1;
  reg [PZL_EST_M2MIN_W-1:0] m2_min_d1;
  reg [PZL_DMP_CONST_W-1:0] ka_factor_d1;

  always @(posedge stage_clk[1]) begin
    floor_d1     <= floor_d0;
    m2_min_d1    <= m2_min_d0;
    ka_factor_d1 <= ka_factor_d0;
  end

  // d1: hold decision and normalization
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

  reg  [  PZL_DMP_PAIR_W-1:0] pairs_d2;
  reg  [    PZL_DMP_M2_W-1:0] m2_d2;
  reg  [    PZL_DMP_M4_W-1:0] m4_d2;
  wire                        use_estimate_pipe[1:HOLD_STAGE];
  wire [  PZL_DMP_PAIR_W-1:0] pairs_pipe[2:RECIP_STAGE + 1];
  wire [ PZL_EST_FLOOR_W-1:0] floor_pipe[1:FLOOR_STAGE];
  wire [ PZL_DMP_CONST_W-1:0] ka_factor_pipe[1:RADICAND_STAGE];

  always @(posedge stage_clk[2]) begin
    pairs_d2 <= zero_pairs({1'b0, m2_d1});
    m2_d2    <= m2_d1;
    m4_d2    <= m4_d1;
  end

  assign use_estimate_pipe[1] = (count_d1 >= PZL_DMP_VALID_COUNT)
                                && (m2_d1 >= {1'b0, m2_min_d1, {PZL_DMP_AVG_FRAC{1'b0}}});
  assign floor_pipe[1]        = floor_d1;
  assign ka_factor_pipe[1]    = ka_factor_d1;
  assign pairs_pipe[2]        = pairs_d2;

  generate
    for (stage = 2; stage <= HOLD_STAGE; stage = stage + 1) begin : g_use_estimate
      reg data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= use_estimate_pipe[stage-1];
      end

      assign use_estimate_pipe[stage] = data_q;
    end

    for (stage = 2; stage <= FLOOR_STAGE; stage = stage + 1) begin : g_floor
      reg [PZL_EST_FLOOR_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= floor_pipe[stage-1];
      end

      assign floor_pipe[stage] = data_q;
    end

    for (stage = 2; stage <= RADICAND_STAGE; stage = stage + 1) begin : g_ka_factor
      reg [PZL_DMP_CONST_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= ka_factor_pipe[stage-1];
      end

      assign ka_factor_pipe[stage] = data_q;
    end

    for (stage = 3; stage <= RECIP_STAGE + 1; stage = stage + 1) begin : g_pairs
      reg [PZL_DMP_PAIR_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= pairs_pipe[stage-1];
      end

      assign pairs_pipe[stage] = data_q;
    end
  endgenerate

  // d2: normalized mantissa and M4 term
  localparam NORM4_W = PZL_DMP_M4_W + 4 * PZL_DMP_MAX_PAIRS;

  // truncated below the mantissa and below X
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_DMP_NORM_W-1:0] m2_normalized_d2 = {1'b0, m2_d2} << (2 * pairs_d2);
  wire [NORM4_W-1:0] m4_normalized_d2 = {{(NORM4_W - PZL_DMP_M4_W) {1'b0}}, m4_d2} << (4 * pairs_d2);
  /* verilator lint_on UNUSEDSIGNAL */
  wire x_overflow_d2 = |m4_normalized_d2[NORM4_W-1:PZL_DMP_RADICAND_W-1+PZL_DMP_X_SHIFT];

  reg [    PZL_DMP_MANT_W-1:0] mantissa_d3;
  reg [PZL_DMP_RADICAND_W-2:0] x_d3;

  always @(posedge stage_clk[3]) begin
    mantissa_d3 <= m2_normalized_d2[PZL_DMP_MANT_LSB+:PZL_DMP_MANT_W];
    x_d3        <= x_overflow_d2 ? X_MAX : m4_normalized_d2[PZL_DMP_X_SHIFT+:PZL_DMP_RADICAND_W-1];
  end

  // d3: mantissa square
  reg [  2*PZL_DMP_MANT_W-1:0] mantissa_square_d4;
  wire [   PZL_DMP_MANT_W-1:0] mantissa_pipe[3:ROOT_STAGE];
  reg [PZL_DMP_RADICAND_W-2:0] x_d4;

  always @(posedge stage_clk[4]) begin
    mantissa_square_d4 <= mantissa_d3 * mantissa_d3;
    x_d4               <= x_d3;
  end

  assign mantissa_pipe[3] = mantissa_d3;

  generate
    for (stage = 4; stage <= ROOT_STAGE; stage = stage + 1) begin : g_mantissa
      reg [PZL_DMP_MANT_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= mantissa_pipe[stage-1];
      end

      assign mantissa_pipe[stage] = data_q;
    end
  endgenerate

  // d4: radicand clamped at zero
  wire signed [PZL_DMP_RADICAND_W-1:0] radicand_signed_d4 =
      $signed({1'b0, mantissa_square_d4, 1'b0}) - $signed({1'b0, x_d4});

  reg [PZL_DMP_RADICAND_W-2:0] radicand_d5;

  always @(posedge stage_clk[RADICAND_STAGE]) begin
    radicand_d5 <= radicand_signed_d4[PZL_DMP_RADICAND_W-1] ? {(PZL_DMP_RADICAND_W - 1) {1'b0}}
                                                            : radicand_signed_d4[PZL_DMP_RADICAND_W-2:0];
  end

  // d5: radicand times 1 / (2 - k_a) in two partial products
  reg [PZL_DMP_RADICAND_W-2:0] radicand_high_product_d6;
  // the low 14 bits fall below the result
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PZL_DMP_RADICAND_W-1:0] radicand_low_product_d6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge stage_clk[RADICAND_STAGE+1]) begin
    radicand_high_product_d6 <= radicand_d5[PZL_DMP_RADICAND_W-2:HALF_W] * ka_factor_pipe[RADICAND_STAGE];
    radicand_low_product_d6  <= radicand_d5[HALF_W-1:0] * ka_factor_pipe[RADICAND_STAGE];
  end

  // d6: sum of the partial products above 2^14, saturated to 32 bits
  wire [PZL_DMP_RADICAND_W-1:0] radicand_upper_d6 =
      {1'b0, radicand_high_product_d6} + {{HALF_W{1'b0}}, radicand_low_product_d6[PZL_DMP_RADICAND_W-1:HALF_W]};
  wire radicand_overflow_d6 = |radicand_upper_d6[PZL_DMP_RADICAND_W-1:PZL_DMP_RADICAND_W-2];

  reg [PZL_DMP_RADICAND_W-1:0] radicand_d7;

  always @(posedge stage_clk[SQRT_IN_STAGE]) begin
    radicand_d7 <= radicand_overflow_d6 ? RADICAND_MAX
                   : {radicand_upper_d6[PZL_DMP_RADICAND_W-3:0],
                      radicand_low_product_d6[HALF_W-1:PZL_DMP_KA_SHIFT]};
  end

  // d21: noise floor max(m >> FLOOR, 1)
  wire [PZL_DMP_MANT_W-1:0] floor_shifted_d21 = mantissa_pipe[FLOOR_STAGE] >> floor_pipe[FLOOR_STAGE];

  reg [PZL_DMP_MANT_W-1:0] noise_floor_d22;
  reg [PZL_DMP_MANT_W-1:0] noise_floor_d23;

  always @(posedge stage_clk[FLOOR_STAGE+1]) begin
    noise_floor_d22 <= (floor_shifted_d21 == {PZL_DMP_MANT_W{1'b0}}) ? {{(PZL_DMP_MANT_W - 1) {1'b0}}, 1'b1}
                                                                     : floor_shifted_d21;
  end

  always @(posedge stage_clk[ROOT_STAGE]) begin
    noise_floor_d23 <= noise_floor_d22;
  end

  // d22: mantissa above the noise floor, compared with the root in d23
  reg signed [PZL_DMP_MANT_W+1:0] floor_margin_d23;

  always @(posedge stage_clk[ROOT_STAGE]) begin
    floor_margin_d23 <= $signed({2'b00, mantissa_pipe[ROOT_STAGE-1]}) - $signed({2'b00, noise_floor_d22});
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
                         < $signed({floor_margin_d23[PZL_DMP_MANT_W+1], floor_margin_d23});

  reg [PZL_DMP_MANT_W-1:0] noise_d24;
  wire [PZL_DMP_ROOT_W-1:0] signal_pipe[ROOT_STAGE:RECIP_STAGE];

  always @(posedge stage_clk[NOISE_STAGE]) begin
    noise_d24 <= above_floor_d23 ? noise_difference_d23 : noise_floor_d23;
  end

  assign signal_pipe[ROOT_STAGE] = signal_root;

  generate
    for (stage = NOISE_STAGE; stage <= RECIP_STAGE; stage = stage + 1) begin : g_signal
      reg [PZL_DMP_ROOT_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= signal_pipe[stage-1];
      end

      assign signal_pipe[stage] = data_q;
    end
  endgenerate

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
  wire [PZL_DMP_EXP_W-1:0] noise_exponent_pipe[NOISE_STAGE:RECIP_STAGE + 1];

  always @(posedge stage_clk[RECIP_IN_STAGE]) begin
    noise_normalized_d25 <= {1'b0, noise_d24} << noise_exponent_d24;
  end

  assign noise_exponent_pipe[NOISE_STAGE] = noise_exponent_d24;

  generate
    for (stage = RECIP_IN_STAGE; stage <= RECIP_STAGE + 1; stage = stage + 1) begin : g_noise_exponent
      reg [PZL_DMP_EXP_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= noise_exponent_pipe[stage-1];
      end

      assign noise_exponent_pipe[stage] = data_q;
    end
  endgenerate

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

  // d38: read the held amplitude, a clear valid bit reads as zero
  reg [SLOT_W-1:0] slot_d39;

  always @(posedge stage_clk[AMP_STAGE]) begin
    slot_d39 <= slot_d38;
  end

  wire                          amp_read_d38 = valid_pipe[AMP_STAGE-1];
  wire                          amp_write_d39 = valid_pipe[AMP_STAGE];
  wire [PZL_DMP_AMP_WORD_W-1:0] amp_word_d39;
  wire [PZL_DMP_AMP_WORD_W-1:0] amp_next_d39;
  reg  [      NUM_CARRIERS-1:0] amp_valid;

  pzl_ram_1r1w #(
      .WIDTH(PZL_DMP_AMP_WORD_W),
      .DEPTH(NUM_CARRIERS)
  ) u_amp_ram (
      .clk    (clk),
      .rd_en  (amp_read_d38),
      .rd_addr(slot_d38),
      .rd_data(amp_word_d39),
      .wr_en  (amp_write_d39),
      .wr_addr(slot_d39),
      .wr_data(amp_next_d39)
  );

  always @(posedge clk or negedge rst_n) begin : amp_valid_block
    integer carrier;
    if (!rst_n) begin
      amp_valid <= {NUM_CARRIERS{1'b0}};
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        if (amp_write_d39 && (slot_d39 == carrier[SLOT_W-1:0])) begin
          amp_valid[carrier] <= 1'b1;
        end
      end
    end
  end

  // d39: held amplitude for the 16-APSK ring terms
  wire [PZL_DMP_AMP_WORD_W-1:0] stored_amp_d39 = amp_valid[slot_d39] ? amp_word_d39 : {PZL_DMP_AMP_WORD_W{1'b0}};
  wire [PZL_DMP_ROOT_W-1:0] held_amp_d39 = first_d39 ? PZL_DMP_AMP_DEFAULT : stored_amp_d39[PZL_DMP_ROOT_W-1:0];
  wire [PZL_DMP_PAIR_W-1:0] held_pairs_d39 = first_d39 ? PZL_DMP_PAIRS_DEFAULT
                                                       : stored_amp_d39[PZL_DMP_ROOT_W+:PZL_DMP_PAIR_W];
  wire [PZL_DMP_ROOT_W-1:0] used_amp_d39 = use_estimate_pipe[AMP_STAGE] ? amplitude : held_amp_d39;
  wire [PZL_DMP_PAIR_W-1:0] used_pairs_d39 = use_estimate_pipe[AMP_STAGE] ? pairs_pipe[AMP_STAGE] : held_pairs_d39;

  assign amp_next_d39 = {used_pairs_d39, used_amp_d39};

  reg [PZL_DMP_ROOT_W-1:0] amplitude_q;
  reg [PZL_DMP_PAIR_W-1:0] pairs_q;

  always @(posedge stage_clk[AMP_STAGE+1]) begin
    amplitude_q <= used_amp_d39;
    pairs_q     <= used_pairs_d39;
  end

  assign amplitude_d40 = amplitude_q;
  assign pairs_d40     = pairs_q;

  // amplitude waits for the reciprocal
  wire [PZL_DMP_ROOT_W-1:0] amplitude_pipe[AMP_STAGE:RECIP_STAGE];

  assign amplitude_pipe[AMP_STAGE] = amplitude;

  generate
    for (stage = AMP_STAGE + 1; stage <= RECIP_STAGE; stage = stage + 1) begin : g_amplitude
      reg [PZL_DMP_ROOT_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= amplitude_pipe[stage-1];
      end

      assign amplitude_pipe[stage] = data_q;
    end
  endgenerate

  // d41: gain and Es/N0 products
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*PZL_DMP_ROOT_W-1:0] gain_product_d42;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*PZL_DMP_ROOT_W-1:0] esn0_product_d42;

  always @(posedge stage_clk[RECIP_STAGE+1]) begin
    gain_product_d42 <= amplitude_pipe[RECIP_STAGE] * reciprocal;
    esn0_product_d42 <= signal_pipe[RECIP_STAGE] * reciprocal;
  end

  // d42: gain mantissa, exponent, Es/N0
  wire [PZL_DMP_EXP_W-1:0] noise_exponent_d42 = noise_exponent_pipe[RECIP_STAGE+1];
  wire [2*PZL_DMP_ROOT_W-1:0] esn0_shifted_d42 = esn0_product_d42 >> (PZL_DMP_ESN0_SHIFT - noise_exponent_d42);

  reg [    PZL_DMP_GAIN_W-1:0] gain_d43;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_d43;
  reg [    PZL_DMP_ESN0_W-1:0] esn0_d43;
  reg [            SLOT_W-1:0] slot_d43;

  always @(posedge stage_clk[HOLD_STAGE]) begin
    gain_d43     <= gain_product_d42[PZL_DMP_GAIN_SHIFT+:PZL_DMP_GAIN_W];
    exponent_d43 <= pairs_pipe[RECIP_STAGE+1] + noise_exponent_d42;
    esn0_d43     <= (|esn0_shifted_d42[2*PZL_DMP_ROOT_W-1:PZL_DMP_ESN0_W]) ? ESN0_MAX : esn0_shifted_d42[PZL_DMP_ESN0_W-1:0];
    slot_d43     <= slot_d42;
  end

  // d42: read the held gain, a clear valid bit reads as zero
  wire                            scale_read_d42 = valid_pipe[HOLD_STAGE-1];
  wire                            hold_write_d43 = valid_pipe[HOLD_STAGE];
  wire [PZL_DMP_SCALE_WORD_W-1:0] scale_word_d43;
  wire [PZL_DMP_SCALE_WORD_W-1:0] scale_next_d43;
  reg  [        NUM_CARRIERS-1:0] scale_valid;

  pzl_ram_1r1w #(
      .WIDTH(PZL_DMP_SCALE_WORD_W),
      .DEPTH(NUM_CARRIERS)
  ) u_scale_ram (
      .clk    (clk),
      .rd_en  (scale_read_d42),
      .rd_addr(slot_d42),
      .rd_data(scale_word_d43),
      .wr_en  (hold_write_d43),
      .wr_addr(slot_d43),
      .wr_data(scale_next_d43)
  );

  always @(posedge clk or negedge rst_n) begin : scale_valid_block
    integer carrier;
    if (!rst_n) begin
      scale_valid <= {NUM_CARRIERS{1'b0}};
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        if (hold_write_d43 && (slot_d43 == carrier[SLOT_W-1:0])) begin
          scale_valid[carrier] <= 1'b1;
        end
      end
    end
  end

  // d43: held scale
  wire [PZL_DMP_ESN0_W*NUM_CARRIERS-1:0] esn0_rows;

  wire [PZL_DMP_SCALE_WORD_W-1:0] stored_scale_d43 = scale_valid[slot_d43] ? scale_word_d43
                                                                           : {PZL_DMP_SCALE_WORD_W{1'b0}};
  wire use_estimate_d43 = use_estimate_pipe[HOLD_STAGE];
  wire [    PZL_DMP_GAIN_W-1:0] held_gain_d43 = first_d43 ? PZL_DMP_GAIN_DEFAULT
                                                          : stored_scale_d43[PZL_DMP_GAIN_W-1:0];
  wire [PZL_DMP_HOLD_EXP_W-1:0] held_exponent_d43 = first_d43 ? PZL_DMP_EXP_DEFAULT
                                                              : stored_scale_d43[PZL_DMP_GAIN_W+:PZL_DMP_HOLD_EXP_W];
  wire [    PZL_DMP_ESN0_W-1:0] held_esn0_d43 = first_d43 ? PZL_DMP_ESN0_DEFAULT
                                                          : esn0_rows[slot_d43*PZL_DMP_ESN0_W+:PZL_DMP_ESN0_W];
  wire [    PZL_DMP_GAIN_W-1:0] used_gain_d43 = use_estimate_d43 ? gain_d43 : held_gain_d43;
  wire [PZL_DMP_HOLD_EXP_W-1:0] used_exponent_d43 = use_estimate_d43 ? exponent_d43 : held_exponent_d43;
  wire [    PZL_DMP_ESN0_W-1:0] used_esn0_d43 = use_estimate_d43 ? esn0_d43 : held_esn0_d43;

  assign scale_next_d43 = {used_exponent_d43, used_gain_d43};

  // Es/N0 stays in flop rows for the register readback
  genvar carrier_row;

  generate
    for (carrier_row = 0; carrier_row < NUM_CARRIERS; carrier_row = carrier_row + 1) begin : g_esn0_row
      localparam [SLOT_W-1:0] ROW_SLOT = carrier_row;

      wire row_clk;
      reg [PZL_DMP_ESN0_W-1:0] row_q;

      pzl_clock_gate u_row_gate (
          .clk        (clk),
          .enable     (hold_write_d43 && (slot_d43 == ROW_SLOT)),
          .test_enable(1'b0),
          .gated_clk  (row_clk)
      );

      always @(posedge row_clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q <= {PZL_DMP_ESN0_W{1'b0}};
        end else begin
          row_q <= used_esn0_d43;
        end
      end

      assign esn0_rows[carrier_row*PZL_DMP_ESN0_W+:PZL_DMP_ESN0_W] = row_q;
    end
  endgenerate

  reg [    PZL_DMP_GAIN_W-1:0] gain_q;
  reg [PZL_DMP_HOLD_EXP_W-1:0] exponent_q;

  always @(posedge stage_clk[HOLD_STAGE+1]) begin
    gain_q     <= used_gain_d43;
    exponent_q <= used_exponent_d43;
  end

  assign gain_d44     = gain_q;
  assign exponent_d44 = exponent_q;
  assign esn0         = esn0_rows;

endmodule
