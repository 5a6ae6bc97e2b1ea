module pzl_demap_project (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        valid_d36,
    input  wire [ 1:0] mod_d36,
    input  wire [15:0] z_i_d36,
    input  wire [15:0] z_q_d36,
    input  wire [31:0] radii_d36,
    output wire        valid_d39,
    output wire [ 1:0] mod_d39,
    output wire        sign_i_d39,
    output wire        sign_q_d39,
    output wire [31:0] radii_d39,
    output wire [17:0] inner_square_d39,
    output wire [17:0] outer_square_d39,
    output wire [53:0] projection_a_d39,
    output wire [53:0] projection_b_d39,
    output wire [53:0] projection_c_d39,
    output wire [99:0] psk_d39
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
  localparam METRIC_W = PZL_DMP_METRIC_W;
  localparam NUM_POINTS = 4;
  localparam START = PZL_DMP_METRIC_STAGE;
  localparam LAST = START + 3;

  // one clock gate per stage bank, opened by the token that enters the stage
  reg  [LAST:START+1] valid_pipe;
  wire [LAST:START+1] stage_load = {valid_pipe[LAST-1:START+1], valid_d36};
  wire [LAST:START+1] stage_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(LAST - START) {1'b0}};
    end else begin
      valid_pipe <= stage_load;
    end
  end

  genvar stage;

  generate
    for (stage = START + 1; stage <= LAST; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  // mode, signs and radii travel to the ring products
  localparam TOKEN_W = MOD_W + 2 + PZL_DMP_RADII_W;

  wire [TOKEN_W-1:0] token_pipe[START:LAST];

  assign token_pipe[START] = {mod_d36, z_i_d36[PZL_DATA_W-1], z_q_d36[PZL_DATA_W-1], radii_d36};

  generate
    for (stage = START + 1; stage <= LAST; stage = stage + 1) begin : g_token
      reg [TOKEN_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= token_pipe[stage-1];
      end

      assign token_pipe[stage] = data_q;
    end
  endgenerate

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
  wire [PZL_DMP_SQUARE_W-1:0] inner_square_pipe[START:LAST];
  wire [PZL_DMP_SQUARE_W-1:0] outer_square_pipe[START:LAST];

  always @(posedge stage_clk[START+1]) begin
    x_d37              <= x_wide_d36[ABS_W-1:0];
    y_d37              <= y_wide_d36[ABS_W-1:0];
    psk_sum_d37        <= z_i_wide + z_q_wide;
    psk_difference_d37 <= z_q_wide - z_i_wide;
  end

  assign inner_square_pipe[START] = inner_square_d36[PZL_DMP_KA_SHIFT+:PZL_DMP_SQUARE_W];
  assign outer_square_pipe[START] = outer_square_d36[PZL_DMP_KA_SHIFT+:PZL_DMP_SQUARE_W];

  generate
    for (stage = START + 1; stage <= LAST; stage = stage + 1) begin : g_inner_square
      reg [PZL_DMP_SQUARE_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= inner_square_pipe[stage-1];
      end

      assign inner_square_pipe[stage] = data_q;
    end

    for (stage = START + 1; stage <= LAST; stage = stage + 1) begin : g_outer_square
      reg [PZL_DMP_SQUARE_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= outer_square_pipe[stage-1];
      end

      assign outer_square_pipe[stage] = data_q;
    end
  endgenerate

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

  always @(posedge stage_clk[START+1]) begin
    psk_i_d37 <= z_i;
    psk_q_d37 <= z_q;
  end

  always @(posedge stage_clk[START+2]) begin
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

  reg [3*PROJ_W-1:0] projection_a_q;
  reg [3*PROJ_W-1:0] projection_b_q;
  reg [3*PROJ_W-1:0] projection_c_q;
  reg [NUM_POINTS*METRIC_W-1:0] psk_q;

  always @(posedge stage_clk[LAST]) begin
    projection_a_q <= {
      product_a2[PZL_DMP_PROJ_SHIFT+:PROJ_W],
      product_a1[PZL_DMP_PROJ_SHIFT+:PROJ_W],
      product_a0[PZL_DMP_PROJ_SHIFT+:PROJ_W]
    };
    projection_b_q <= {
      product_b2[PZL_DMP_PROJ_SHIFT+:PROJ_W],
      product_b1[PZL_DMP_PROJ_SHIFT+:PROJ_W],
      product_b0[PZL_DMP_PROJ_SHIFT+:PROJ_W]
    };
    projection_c_q <= {
      product_c2[PZL_DMP_PROJ_SHIFT+:PROJ_W],
      product_c1[PZL_DMP_PROJ_SHIFT+:PROJ_W],
      product_c0[PZL_DMP_PROJ_SHIFT+:PROJ_W]
    };
    psk_q <= {
      psk_v_d38[METRIC_W-1:0],
      {{(METRIC_W - PZL_DATA_W - 2) {psk_q_d38[PZL_DATA_W-1]}}, psk_q_d38, 2'b00},
      psk_u_d38[METRIC_W-1:0],
      {{(METRIC_W - PZL_DATA_W - 2) {psk_i_d38[PZL_DATA_W-1]}}, psk_i_d38, 2'b00}
    };
  end

  assign valid_d39        = valid_pipe[LAST];
  assign mod_d39          = token_pipe[LAST][TOKEN_W-1-:MOD_W];
  assign sign_i_d39       = token_pipe[LAST][PZL_DMP_RADII_W+1];
  assign sign_q_d39       = token_pipe[LAST][PZL_DMP_RADII_W];
  assign radii_d39        = token_pipe[LAST][PZL_DMP_RADII_W-1:0];
  assign inner_square_d39 = inner_square_pipe[LAST];
  assign outer_square_d39 = outer_square_pipe[LAST];
  assign projection_a_d39 = projection_a_q;
  assign projection_b_d39 = projection_b_q;
  assign projection_c_d39 = projection_c_q;
  assign psk_d39          = psk_q;

endmodule
