module pzl_demap_metric (
    input  wire        clk,
    input  wire [ 1:0] mod_d36,
    input  wire [15:0] z_i_d36,
    input  wire [15:0] z_q_d36,
    input  wire [31:0] radii_d36,
    input  wire [15:0] amplitude_d40,
    input  wire [ 3:0] pairs_d40,
    output wire [71:0] coef_d47,
    output wire [ 3:0] hard_d47
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam MOD_W = 2;
  localparam CONST_W = PZL_DMP_CONST_W;
  localparam ABS_W = PZL_DMP_ABS_W;
  localparam SUM_W = ABS_W + 1;
  localparam TRIG_W = ABS_W + CONST_W;
  localparam PROJ_PRODUCT_W = SUM_W + CONST_W + 1;
  localparam PROJ_W = PZL_DMP_PROJ_W;
  localparam RING_PRODUCT_W = PROJ_W + CONST_W + 1;
  localparam RING_W = RING_PRODUCT_W - PZL_DMP_RING_SHIFT;
  localparam TERM_PRODUCT_W = PZL_DMP_ROOT_W + PZL_DMP_SQUARE_W;
  localparam TERM_W = TERM_PRODUCT_W - PZL_DMP_TERM_BASE;
  localparam METRIC_W = PZL_DMP_METRIC_W;
  localparam DELTA_W = METRIC_W + 1;
  localparam COEF_W = PZL_DMP_COEF_W;
  localparam NUM_POINTS = 4;
  localparam NUM_BITS = PZL_NUM_LLR;
  localparam SET_W = NUM_POINTS * METRIC_W;
  localparam START = PZL_DMP_METRIC_STAGE;
  localparam DELTA_STAGE = START + 9;

  localparam signed [DELTA_W-1:0] COEF_MAX = (1 <<< (COEF_W - 1)) - 1;
  localparam signed [DELTA_W-1:0] COEF_MIN = -(1 <<< (COEF_W - 1));
  localparam signed [DELTA_W-1:0] ROUND_HALF = 1 <<< (PZL_DMP_METRIC_FRAC - 1);


  reg [MOD_W-1:0] mod_pipe[START+1:DELTA_STAGE];
  reg sign_i_pipe[START+1:DELTA_STAGE];
  reg sign_q_pipe[START+1:DELTA_STAGE];
  reg [PZL_DMP_RADII_W-1:0] radii_pipe[START+1:START + 3];

  always @(posedge clk) begin : loop_block_1
    integer stage;
    mod_pipe[START+1]    <= mod_d36;
    sign_i_pipe[START+1] <= z_i_d36[PZL_DATA_W-1];
    sign_q_pipe[START+1] <= z_q_d36[PZL_DATA_W-1];
    radii_pipe[START+1]  <= radii_d36;
    for (stage = START + 2; stage <= DELTA_STAGE; stage = stage + 1) begin
      mod_pipe[stage]    <= mod_pipe[stage-1];
      sign_i_pipe[stage] <= sign_i_pipe[stage-1];
      sign_q_pipe[stage] <= sign_q_pipe[stage-1];
    end
    for (stage = START + 2; stage <= START + 3; stage = stage + 1) begin
      radii_pipe[stage] <= radii_pipe[stage-1];
    end
  end

  // d36: folded symbol, 8-PSK sums, squared radii
  wire signed [PZL_DATA_W-1:0] z_i = z_i_d36;
  wire signed [PZL_DATA_W-1:0] z_q = z_q_d36;
  wire signed [SUM_W-1:0] z_i_wide = {z_i[PZL_DATA_W-1], z_i};
  wire signed [SUM_W-1:0] z_q_wide = {z_q[PZL_DATA_W-1], z_q};
  wire [CONST_W-1:0] inner_radius_d36 = radii_d36[PZL_DMP_R1_LSB+:CONST_W];
  wire [CONST_W-1:0] outer_radius_d36 = radii_d36[PZL_DMP_R2_LSB+:CONST_W];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] x_wide_d36 = z_i[PZL_DATA_W-1] ? -z_i_wide : z_i_wide;
  wire [SUM_W-1:0] y_wide_d36 = z_q[PZL_DATA_W-1] ? -z_q_wide : z_q_wide;
  wire [2*CONST_W-1:0] inner_square_d36 = inner_radius_d36 * inner_radius_d36;
  wire [2*CONST_W-1:0] outer_square_d36 = outer_radius_d36 * outer_radius_d36;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ABS_W-1:0] x_d37;
  reg [ABS_W-1:0] y_d37;
  reg signed [SUM_W-1:0] psk_sum_d37;
  reg signed [SUM_W-1:0] psk_difference_d37;
  reg [PZL_DMP_SQUARE_W-1:0] inner_square_pipe[START+1:START + 4];
  reg [PZL_DMP_SQUARE_W-1:0] outer_square_pipe[START+1:START + 4];

  always @(posedge clk) begin : loop_block_2
    integer stage;
    x_d37              <= x_wide_d36[ABS_W-1:0];
    y_d37              <= y_wide_d36[ABS_W-1:0];
    psk_sum_d37        <= z_i_wide + z_q_wide;
    psk_difference_d37 <= z_q_wide - z_i_wide;
    inner_square_pipe[START+1] <= inner_square_d36[PZL_DMP_KA_SHIFT+:PZL_DMP_SQUARE_W];
    outer_square_pipe[START+1] <= outer_square_d36[PZL_DMP_KA_SHIFT+:PZL_DMP_SQUARE_W];
    for (stage = START + 2; stage <= START + 4; stage = stage + 1) begin
      inner_square_pipe[stage] <= inner_square_pipe[stage-1];
      outer_square_pipe[stage] <= outer_square_pipe[stage-1];
    end
  end

  // d37: trigonometric products
  wire signed [CONST_W:0] cos45_signed = {1'b0, PZL_DMP_COS45};

  reg [TRIG_W-1:0] x_cos_d38;
  reg [TRIG_W-1:0] x_sin_d38;
  reg [TRIG_W-1:0] y_cos_d38;
  reg [TRIG_W-1:0] y_sin_d38;
  reg [SUM_W-1:0] fold_sum_d38;
  reg signed [SUM_W-1:0] fold_difference_d38;
  reg signed [SUM_W-1:0] fold_mirror_d38;
  reg signed [PROJ_PRODUCT_W-1:0] psk_u_product_d38;
  reg signed [PROJ_PRODUCT_W-1:0] psk_v_product_d38;
  reg signed [PZL_DATA_W-1:0] psk_i_d38;
  reg signed [PZL_DATA_W-1:0] psk_q_d38;
  reg signed [PZL_DATA_W-1:0] psk_i_d37;
  reg signed [PZL_DATA_W-1:0] psk_q_d37;

  always @(posedge clk) begin
    psk_i_d37 <= z_i;
    psk_q_d37 <= z_q;
  end

  always @(posedge clk) begin
    x_cos_d38           <= x_d37 * PZL_DMP_COS15;
    x_sin_d38           <= x_d37 * PZL_DMP_SIN15;
    y_cos_d38           <= y_d37 * PZL_DMP_COS15;
    y_sin_d38           <= y_d37 * PZL_DMP_SIN15;
    fold_sum_d38        <= {1'b0, x_d37} + {1'b0, y_d37};
    fold_difference_d38 <= $signed({1'b0, y_d37}) - $signed({1'b0, x_d37});
    fold_mirror_d38     <= $signed({1'b0, x_d37}) - $signed({1'b0, y_d37});
    psk_u_product_d38   <= psk_sum_d37 * cos45_signed;
    psk_v_product_d38   <= psk_difference_d37 * cos45_signed;
    psk_i_d38           <= psk_i_d37;
    psk_q_d38           <= psk_q_d37;
  end

  // d38: projections in half LSB, quadrant point (a), mirror across Q (b) and across I (c)
  wire signed [PROJ_PRODUCT_W-1:0] x_cos_signed = {{(PROJ_PRODUCT_W - TRIG_W) {1'b0}}, x_cos_d38};
  wire signed [PROJ_PRODUCT_W-1:0] x_sin_signed = {{(PROJ_PRODUCT_W - TRIG_W) {1'b0}}, x_sin_d38};
  wire signed [PROJ_PRODUCT_W-1:0] y_cos_signed = {{(PROJ_PRODUCT_W - TRIG_W) {1'b0}}, y_cos_d38};
  wire signed [PROJ_PRODUCT_W-1:0] y_sin_signed = {{(PROJ_PRODUCT_W - TRIG_W) {1'b0}}, y_sin_d38};
  wire signed [SUM_W:0] fold_sum_signed = {1'b0, fold_sum_d38};

  // the products keep every bit, and the projections drop the bits below half an LSB
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROJ_PRODUCT_W-1:0] product_a0 = fold_sum_signed * cos45_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_b0 = fold_difference_d38 * cos45_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_c0 = fold_mirror_d38 * cos45_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_a1 = x_cos_signed + y_sin_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_b1 = y_sin_signed - x_cos_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_c1 = x_cos_signed - y_sin_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_a2 = x_sin_signed + y_cos_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_b2 = y_cos_signed - x_sin_signed;
  wire signed [PROJ_PRODUCT_W-1:0] product_c2 = x_sin_signed - y_cos_signed;
  wire signed [PROJ_PRODUCT_W-1:0] psk_u_d38 = psk_u_product_d38 >>> PZL_DMP_PSK8_SHIFT;
  wire signed [PROJ_PRODUCT_W-1:0] psk_v_d38 = psk_v_product_d38 >>> PZL_DMP_PSK8_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PROJ_W-1:0] projection_a_d39[0:2];
  reg signed [PROJ_W-1:0] projection_b_d39[0:2];
  reg signed [PROJ_W-1:0] projection_c_d39[0:2];
  reg signed [METRIC_W-1:0] psk_pipe[START+3:START + 6][0:3];

  always @(posedge clk) begin : loop_block_3
    integer stage;
    integer point;
    projection_a_d39[0] <= product_a0[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_b_d39[0] <= product_b0[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_c_d39[0] <= product_c0[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_a_d39[1] <= product_a1[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_b_d39[1] <= product_b1[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_c_d39[1] <= product_c1[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_a_d39[2] <= product_a2[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_b_d39[2] <= product_b2[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    projection_c_d39[2] <= product_c2[PZL_DMP_PROJ_SHIFT+:PROJ_W];
    psk_pipe[START+3][0] <= {{(METRIC_W - PZL_DATA_W - 2) {psk_i_d38[PZL_DATA_W-1]}}, psk_i_d38, 2'b00};
    psk_pipe[START+3][1] <= psk_u_d38[METRIC_W-1:0];
    psk_pipe[START+3][2] <= {{(METRIC_W - PZL_DATA_W - 2) {psk_q_d38[PZL_DATA_W-1]}}, psk_q_d38, 2'b00};
    psk_pipe[START+3][3] <= psk_v_d38[METRIC_W-1:0];
    for (stage = START + 4; stage <= START + 6; stage = stage + 1) begin
      for (point = 0; point < NUM_POINTS; point = point + 1) begin
        psk_pipe[stage][point] <= psk_pipe[stage-1][point];
      end
    end
  end

  // d39: projections times the ring radii, in quarter LSB
  // point k uses projection 0, 1, 2, 0 on the outer, outer, outer, inner ring
  wire [CONST_W-1:0] inner_radius_d39 = radii_pipe[START+3][PZL_DMP_R1_LSB+:CONST_W];
  wire [CONST_W-1:0] outer_radius_d39 = radii_pipe[START+3][PZL_DMP_R2_LSB+:CONST_W];

  function automatic [CONST_W-1:0] point_radius;
    input integer index;
    input [CONST_W-1:0] inner;
    input [CONST_W-1:0] outer;
    begin
      point_radius = (index == NUM_POINTS - 1) ? inner : outer;
    end
  endfunction

  function automatic integer point_projection;
    input integer index;
    begin
      point_projection = (index == NUM_POINTS - 1) ? 0 : index;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [RING_W-1:0] ring_scaled;
    input [CONST_W-1:0] radius;
    input signed [PROJ_W-1:0] projection;
    reg signed [RING_PRODUCT_W-1:0] product;
    begin
      product = $signed({1'b0, radius}) * projection;
      ring_scaled = product[RING_PRODUCT_W-1:PZL_DMP_RING_SHIFT];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [RING_W-1:0] ring_a_pipe[START+4:START + 6][0:NUM_POINTS-1];
  reg signed [RING_W-1:0] ring_b_pipe[START+4:START + 6][0:NUM_POINTS-1];
  reg signed [RING_W-1:0] ring_c_pipe[START+4:START + 6][0:NUM_POINTS-1];

  always @(posedge clk) begin : loop_block_4
    integer stage;
    integer point;
    for (point = 0; point < NUM_POINTS; point = point + 1) begin
      ring_a_pipe[START+4][point] <= ring_scaled(point_radius(point, inner_radius_d39, outer_radius_d39),
                                                 projection_a_d39[point_projection(point)]);
      ring_b_pipe[START+4][point] <= ring_scaled(point_radius(point, inner_radius_d39, outer_radius_d39),
                                                 projection_b_d39[point_projection(point)]);
      ring_c_pipe[START+4][point] <= ring_scaled(point_radius(point, inner_radius_d39, outer_radius_d39),
                                                 projection_c_d39[point_projection(point)]);
    end
    for (stage = START + 5; stage <= START + 6; stage = stage + 1) begin
      for (point = 0; point < NUM_POINTS; point = point + 1) begin
        ring_a_pipe[stage][point] <= ring_a_pipe[stage-1][point];
        ring_b_pipe[stage][point] <= ring_b_pipe[stage-1][point];
        ring_c_pipe[stage][point] <= ring_c_pipe[stage-1][point];
      end
    end
  end

  // d40: ring terms 2 A R^2
  reg [TERM_PRODUCT_W-1:0] inner_term_product_d41;
  reg [TERM_PRODUCT_W-1:0] outer_term_product_d41;
  reg [PZL_DMP_PAIR_W-1:0] pairs_d41;

  always @(posedge clk) begin
    inner_term_product_d41 <= amplitude_d40 * inner_square_pipe[START+4];
    outer_term_product_d41 <= amplitude_d40 * outer_square_pipe[START+4];
    pairs_d41              <= pairs_d40;
  end

  // d41: exponent of the amplitude
  localparam TERM_SHIFT_W = 5;

  wire [TERM_SHIFT_W-1:0] term_shift_d41 = PZL_DMP_TERM_BASE[TERM_SHIFT_W-1:0] + {1'b0, pairs_d41};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_PRODUCT_W-1:0] inner_term_wide_d41 = inner_term_product_d41 >> term_shift_d41;
  wire [TERM_PRODUCT_W-1:0] outer_term_wide_d41 = outer_term_product_d41 >> term_shift_d41;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [TERM_W-1:0] inner_term_d42;
  reg [TERM_W-1:0] outer_term_d42;

  always @(posedge clk) begin
    inner_term_d42 <= inner_term_wide_d41[TERM_W-1:0];
    outer_term_d42 <= outer_term_wide_d41[TERM_W-1:0];
  end

  // d42: point metrics, 8-PSK negations
  wire signed [METRIC_W-1:0] inner_term_signed = {{(METRIC_W - TERM_W) {1'b0}}, inner_term_d42};
  wire signed [METRIC_W-1:0] outer_term_signed = {{(METRIC_W - TERM_W) {1'b0}}, outer_term_d42};

  function automatic signed [METRIC_W-1:0] widened;
    input signed [RING_W-1:0] value;
    begin
      widened = {{(METRIC_W - RING_W) {value[RING_W-1]}}, value};
    end
  endfunction

  reg signed [METRIC_W-1:0] alpha_d43[0:NUM_POINTS-1];
  reg signed [METRIC_W-1:0] beta_d43[0:NUM_POINTS-1];
  reg signed [METRIC_W-1:0] gamma_d43[0:NUM_POINTS-1];
  reg signed [METRIC_W-1:0] psk_d43[0:NUM_POINTS-1];
  reg signed [METRIC_W-1:0] psk_negated_d43[0:NUM_POINTS-1];

  always @(posedge clk) begin : loop_block_5
    integer point;
    for (point = 0; point < NUM_POINTS; point = point + 1) begin
      alpha_d43[point] <= widened(ring_a_pipe[START+6][point])
                          - ((point == NUM_POINTS - 1) ? inner_term_signed : outer_term_signed);
      beta_d43[point]  <= widened(ring_b_pipe[START+6][point])
                          - ((point == NUM_POINTS - 1) ? inner_term_signed : outer_term_signed);
      gamma_d43[point] <= widened(ring_c_pipe[START+6][point])
                          - ((point == NUM_POINTS - 1) ? inner_term_signed : outer_term_signed);
      psk_d43[point]         <= psk_pipe[START+6][point];
      psk_negated_d43[point] <= -psk_pipe[START+6][point];
    end
  end

  // d43: candidate sets per bit, first level of the maxima
  // 8-PSK order is i, u, q, v, 16-APSK order is alpha, beta, gamma per point
  wire [SET_W-1:0] alpha_set = {alpha_d43[3], alpha_d43[2], alpha_d43[1], alpha_d43[0]};
  wire [SET_W-1:0] beta_set = {beta_d43[3], beta_d43[2], beta_d43[1], beta_d43[0]};
  wire [SET_W-1:0] gamma_set = {gamma_d43[3], gamma_d43[2], gamma_d43[1], gamma_d43[0]};
  wire [SET_W-1:0] apsk_first_zero = {alpha_d43[1], alpha_d43[0], alpha_d43[1], alpha_d43[0]};
  wire [SET_W-1:0] apsk_first_one = {alpha_d43[3], alpha_d43[2], alpha_d43[3], alpha_d43[2]};
  wire [SET_W-1:0] apsk_second_zero = {alpha_d43[2], alpha_d43[0], alpha_d43[2], alpha_d43[0]};
  wire [SET_W-1:0] apsk_second_one = {alpha_d43[3], alpha_d43[1], alpha_d43[3], alpha_d43[1]};

  wire signed [METRIC_W-1:0] psk_i = psk_d43[0];
  wire signed [METRIC_W-1:0] psk_u = psk_d43[1];
  wire signed [METRIC_W-1:0] psk_q = psk_d43[2];
  wire signed [METRIC_W-1:0] psk_v = psk_d43[3];
  wire signed [METRIC_W-1:0] psk_minus_i = psk_negated_d43[0];
  wire signed [METRIC_W-1:0] psk_minus_u = psk_negated_d43[1];
  wire signed [METRIC_W-1:0] psk_minus_q = psk_negated_d43[2];
  wire signed [METRIC_W-1:0] psk_minus_v = psk_negated_d43[3];

  wire psk8_d43 = mod_pipe[START+7] == PZL_MOD_8PSK;
  wire [NUM_BITS*SET_W-1:0] zero_sets = psk8_d43
      ? {{SET_W{1'b0}},
         psk_minus_i, psk_v, psk_q, psk_u,
         psk_minus_v, psk_q, psk_u, psk_i,
         psk_minus_u, psk_minus_i, psk_u, psk_i}
      : {alpha_set, alpha_set, apsk_second_zero, apsk_first_zero};
  wire [NUM_BITS*SET_W-1:0] one_sets = psk8_d43
      ? {{SET_W{1'b0}},
         psk_minus_v, psk_minus_q, psk_minus_u, psk_i,
         psk_minus_q, psk_minus_u, psk_minus_i, psk_v,
         psk_minus_v, psk_minus_q, psk_v, psk_q}
      : {gamma_set, beta_set, apsk_second_one, apsk_first_one};

  function automatic signed [METRIC_W-1:0] candidate;
    input [NUM_BITS*SET_W-1:0] sets;
    input integer bit_number;
    input integer entry;
    begin
      candidate = sets[bit_number*SET_W+entry*METRIC_W+:METRIC_W];
    end
  endfunction

  function automatic signed [METRIC_W-1:0] larger;
    input signed [METRIC_W-1:0] first;
    input signed [METRIC_W-1:0] second;
    begin
      larger = (second > first) ? second : first;
    end
  endfunction

  reg signed [METRIC_W-1:0] zero_pair_d44[0:NUM_BITS-1][0:1];
  reg signed [METRIC_W-1:0] one_pair_d44[0:NUM_BITS-1][0:1];

  always @(posedge clk) begin : loop_block_6
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      zero_pair_d44[bit_index][0] <= larger(candidate(zero_sets, bit_index, 0), candidate(zero_sets, bit_index, 1));
      zero_pair_d44[bit_index][1] <= larger(candidate(zero_sets, bit_index, 2), candidate(zero_sets, bit_index, 3));
      one_pair_d44[bit_index][0]  <= larger(candidate(one_sets, bit_index, 0), candidate(one_sets, bit_index, 1));
      one_pair_d44[bit_index][1]  <= larger(candidate(one_sets, bit_index, 2), candidate(one_sets, bit_index, 3));
    end
  end

  // d44: second level of the maxima
  reg signed [METRIC_W-1:0] zero_best_d45[0:NUM_BITS-1];
  reg signed [METRIC_W-1:0] one_best_d45[0:NUM_BITS-1];

  always @(posedge clk) begin : loop_block_7
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      zero_best_d45[bit_index] <= larger(zero_pair_d44[bit_index][0], zero_pair_d44[bit_index][1]);
      one_best_d45[bit_index]  <= larger(one_pair_d44[bit_index][0], one_pair_d44[bit_index][1]);
    end
  end

  // d45: differences, the 16-APSK quadrant bits swap their sets for a negative coordinate
  wire apsk_d45 = mod_pipe[DELTA_STAGE] == PZL_MOD_16APSK;
  wire [NUM_BITS-1:0] swap_d45 = {apsk_d45 && sign_q_pipe[DELTA_STAGE], apsk_d45 && sign_i_pipe[DELTA_STAGE], 2'b00};

  reg signed [DELTA_W-1:0] delta_d46[0:NUM_BITS-1];

  always @(posedge clk) begin : loop_block_8
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      if (swap_d45[bit_index]) begin
        delta_d46[bit_index] <= one_best_d45[bit_index] - zero_best_d45[bit_index];
      end else begin
        delta_d46[bit_index] <= zero_best_d45[bit_index] - one_best_d45[bit_index];
      end
    end
  end

  // d46: round to whole LSB, saturate, decide
  function automatic [COEF_W-1:0] coefficient;
    input signed [DELTA_W-1:0] delta;
    reg signed [DELTA_W-1:0] rounded;
    begin
      rounded = (delta + ROUND_HALF) >>> PZL_DMP_METRIC_FRAC;
      if (rounded > COEF_MAX) begin
        coefficient = COEF_MAX[COEF_W-1:0];
      end else if (rounded < COEF_MIN) begin
        coefficient = COEF_MIN[COEF_W-1:0];
      end else begin
        coefficient = rounded[COEF_W-1:0];
      end
    end
  endfunction

  reg [NUM_BITS*COEF_W-1:0] coef_q;
  reg [NUM_BITS-1:0] hard_q;

  always @(posedge clk) begin : loop_block_9
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      coef_q[bit_index*COEF_W+:COEF_W] <= coefficient(delta_d46[bit_index]);
      hard_q[bit_index] <= delta_d46[bit_index][DELTA_W-1];
    end
  end

  assign coef_d47 = coef_q;
  assign hard_d47 = hard_q;

endmodule
