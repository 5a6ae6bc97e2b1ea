module pzl_demap_maxlog (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        valid_d39,
    input  wire [ 1:0] mod_d39,
    input  wire        sign_i_d39,
    input  wire        sign_q_d39,
    input  wire [31:0] radii_d39,
    input  wire [17:0] inner_square_d39,
    input  wire [17:0] outer_square_d39,
    input  wire [53:0] projection_a_d39,
    input  wire [53:0] projection_b_d39,
    input  wire [53:0] projection_c_d39,
    input  wire [99:0] psk_d39,
    input  wire [15:0] amplitude_d40,
    input  wire [ 3:0] pairs_d40,
    output wire [71:0] coef_d47,
    output wire [ 3:0] hard_d47
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam MOD_W = 2;
  localparam CONST_W = PZL_DMP_CONST_W;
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

  localparam FIRST = START + 4;
  localparam LAST = DELTA_STAGE + 2;

  // one clock gate per stage bank, opened by the token that enters the stage
  reg  [LAST-1:FIRST] valid_pipe;
  wire [  LAST:FIRST] stage_load = {valid_pipe, valid_d39};
  wire [  LAST:FIRST] stage_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(LAST - FIRST) {1'b0}};
    end else begin
      valid_pipe <= stage_load[LAST-1:FIRST];
    end
  end

  genvar stage;

  generate
    for (stage = FIRST; stage <= LAST; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  // mode and signs travel to the differences
  localparam TOKEN_W = MOD_W + 2;

  wire [TOKEN_W-1:0] token_pipe[START+3:DELTA_STAGE];
  reg [PZL_DMP_SQUARE_W-1:0] inner_square_d40;
  reg [PZL_DMP_SQUARE_W-1:0] outer_square_d40;

  assign token_pipe[START+3] = {mod_d39, sign_i_d39, sign_q_d39};

  always @(posedge stage_clk[FIRST]) begin
    inner_square_d40 <= inner_square_d39;
    outer_square_d40 <= outer_square_d39;
  end

  generate
    for (stage = FIRST; stage <= DELTA_STAGE; stage = stage + 1) begin : g_token
      reg [TOKEN_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= token_pipe[stage-1];
      end

      assign token_pipe[stage] = data_q;
    end
  endgenerate

  wire signed [PROJ_W-1:0] projection_a[0:2];
  wire signed [PROJ_W-1:0] projection_b[0:2];
  wire signed [PROJ_W-1:0] projection_c[0:2];
  wire signed [METRIC_W-1:0] psk_pipe[START+3:START + 6][0:NUM_POINTS-1];

  genvar lane;

  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_projection
      assign projection_a[lane] = projection_a_d39[lane*PROJ_W+:PROJ_W];
      assign projection_b[lane] = projection_b_d39[lane*PROJ_W+:PROJ_W];
      assign projection_c[lane] = projection_c_d39[lane*PROJ_W+:PROJ_W];
    end

    for (lane = 0; lane < NUM_POINTS; lane = lane + 1) begin : g_psk
      assign psk_pipe[START+3][lane] = psk_d39[lane*METRIC_W+:METRIC_W];

      for (stage = FIRST; stage <= START + 6; stage = stage + 1) begin : g_stage
        reg signed [METRIC_W-1:0] data_q;

        always @(posedge stage_clk[stage]) begin
          data_q <= psk_pipe[stage-1][lane];
        end

        assign psk_pipe[stage][lane] = data_q;
      end
    end
  endgenerate

  // d39: projections times the ring radii, in quarter LSB
  // point k uses projection 0, 1, 2, 0 on the outer, outer, outer, inner ring
  wire [CONST_W-1:0] inner_radius_d39 = radii_d39[PZL_DMP_R1_LSB+:CONST_W];
  wire [CONST_W-1:0] outer_radius_d39 = radii_d39[PZL_DMP_R2_LSB+:CONST_W];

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

  wire signed [RING_W-1:0] ring_a_pipe[START+3:START + 6][0:NUM_POINTS-1];
  wire signed [RING_W-1:0] ring_b_pipe[START+3:START + 6][0:NUM_POINTS-1];
  wire signed [RING_W-1:0] ring_c_pipe[START+3:START + 6][0:NUM_POINTS-1];

  generate
    for (lane = 0; lane < NUM_POINTS; lane = lane + 1) begin : g_ring
      assign ring_a_pipe[START+3][lane] = ring_scaled(
          point_radius(
              lane, inner_radius_d39, outer_radius_d39
          ),
          projection_a[point_projection(
              lane)]
      );
      assign ring_b_pipe[START+3][lane] = ring_scaled(
          point_radius(
              lane, inner_radius_d39, outer_radius_d39
          ),
          projection_b[point_projection(
              lane)]
      );
      assign ring_c_pipe[START+3][lane] = ring_scaled(
          point_radius(
              lane, inner_radius_d39, outer_radius_d39
          ),
          projection_c[point_projection(
              lane)]
      );

      for (stage = FIRST; stage <= START + 6; stage = stage + 1) begin : g_ring_a
        reg signed [RING_W-1:0] data_q;

        always @(posedge stage_clk[stage]) begin
          data_q <= ring_a_pipe[stage-1][lane];
        end

        assign ring_a_pipe[stage][lane] = data_q;
      end

      for (stage = FIRST; stage <= START + 6; stage = stage + 1) begin : g_ring_b
        reg signed [RING_W-1:0] data_q;

        always @(posedge stage_clk[stage]) begin
          data_q <= ring_b_pipe[stage-1][lane];
        end

        assign ring_b_pipe[stage][lane] = data_q;
      end

      for (stage = FIRST; stage <= START + 6; stage = stage + 1) begin : g_ring_c
        reg signed [RING_W-1:0] data_q;

        always @(posedge stage_clk[stage]) begin
          data_q <= ring_c_pipe[stage-1][lane];
        end

        assign ring_c_pipe[stage][lane] = data_q;
      end
    end
  endgenerate

  // d40: ring terms 2 A R^2
  reg [TERM_PRODUCT_W-1:0] inner_term_product_d41;
  reg [TERM_PRODUCT_W-1:0] outer_term_product_d41;
  reg [PZL_DMP_PAIR_W-1:0] pairs_d41;

  always @(posedge stage_clk[START+5]) begin
    inner_term_product_d41 <= amplitude_d40 * inner_square_d40;
    outer_term_product_d41 <= amplitude_d40 * outer_square_d40;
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

  always @(posedge stage_clk[START+6]) begin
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

  always @(posedge stage_clk[START+7]) begin : loop_block_5
    integer point;
    for (point = 0; point < NUM_POINTS; point = point + 1) begin
      alpha_d43[point] <= widened(
          ring_a_pipe[START+6][point]
      ) - ((point == NUM_POINTS - 1) ? inner_term_signed : outer_term_signed);
      beta_d43[point] <= widened(
          ring_b_pipe[START+6][point]
      ) - ((point == NUM_POINTS - 1) ? inner_term_signed : outer_term_signed);
      gamma_d43[point] <= widened(
          ring_c_pipe[START+6][point]
      ) - ((point == NUM_POINTS - 1) ? inner_term_signed : outer_term_signed);
      psk_d43[point] <= psk_pipe[START+6][point];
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

  wire psk8_d43 = token_pipe[START+7][TOKEN_W-1-:MOD_W] == PZL_MOD_8PSK;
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
  reg signed [METRIC_W-1:0] one_pair_d44 [0:NUM_BITS-1][0:1];

  always @(posedge stage_clk[START+8]) begin : loop_block_6
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      zero_pair_d44[bit_index][0] <= larger(
          candidate(zero_sets, bit_index, 0), candidate(zero_sets, bit_index, 1)
      );
      zero_pair_d44[bit_index][1] <= larger(
          candidate(zero_sets, bit_index, 2), candidate(zero_sets, bit_index, 3)
      );
      one_pair_d44[bit_index][0] <= larger(
          candidate(one_sets, bit_index, 0), candidate(one_sets, bit_index, 1)
      );
      one_pair_d44[bit_index][1] <= larger(
          candidate(one_sets, bit_index, 2), candidate(one_sets, bit_index, 3)
      );
    end
  end

  // d44: second level of the maxima
  reg signed [METRIC_W-1:0] zero_best_d45[0:NUM_BITS-1];
  reg signed [METRIC_W-1:0] one_best_d45 [0:NUM_BITS-1];

  always @(posedge stage_clk[DELTA_STAGE]) begin : loop_block_7
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      zero_best_d45[bit_index] <= larger(zero_pair_d44[bit_index][0], zero_pair_d44[bit_index][1]);
      one_best_d45[bit_index]  <= larger(one_pair_d44[bit_index][0], one_pair_d44[bit_index][1]);
    end
  end

  // d45: differences, the 16-APSK quadrant bits swap their sets for a negative coordinate
  wire [TOKEN_W-1:0] token_d45 = token_pipe[DELTA_STAGE];
  wire apsk_d45 = token_d45[TOKEN_W-1-:MOD_W] == PZL_MOD_16APSK;
  wire [NUM_BITS-1:0] swap_d45 = {apsk_d45 && token_d45[0], apsk_d45 && token_d45[1], 2'b00};

  reg signed [DELTA_W-1:0] delta_d46[0:NUM_BITS-1];

  always @(posedge stage_clk[DELTA_STAGE+1]) begin : loop_block_8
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

  always @(posedge stage_clk[LAST]) begin : loop_block_9
    integer bit_index;
    for (bit_index = 0; bit_index < NUM_BITS; bit_index = bit_index + 1) begin
      coef_q[bit_index*COEF_W+:COEF_W] <= coefficient(delta_d46[bit_index]);
      hard_q[bit_index] <= delta_d46[bit_index][DELTA_W-1];
    end
  end

  assign coef_d47 = coef_q;
  assign hard_d47 = hard_q;

endmodule
