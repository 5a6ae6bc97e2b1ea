module pzl_cpr_detect (
    clk,
    stage_enable,
    mod_s1,
    ring_sum_s1,
    clock_cfg_s1,
    metric_s1,
    lock_s1,
    prev_i_s1,
    prev_q_s1,
    z_i_s6,
    z_q_s6,
    acq_s11,
    error_s11,
    lock_s11,
    lock_s14,
    metric_s14,
    y_i_s14,
    y_q_s14,
    w_i_s14,
    w_q_s14
);

  `include "pzl_defs.vh"
  `include "pzl_cpr_defs.vh"

  localparam MOD_W = 2;
  localparam POINT_SEL_W = 3;
  localparam PRODUCT_W = PZL_CPR_POINT_PROD_W;
  localparam STAGE_10 = PZL_CPR_DECIDE_STAGE + 1;
  localparam STAGE_12 = PZL_CPR_LOCK_STAGE + 1;

  // point magnitude selects
  localparam [POINT_SEL_W-1:0] POINT_ZERO = 3'd0;
  localparam [POINT_SEL_W-1:0] POINT_ONE = 3'd1;
  localparam [POINT_SEL_W-1:0] POINT_COS45 = 3'd2;
  localparam [POINT_SEL_W-1:0] POINT_COS15 = 3'd3;
  localparam [POINT_SEL_W-1:0] POINT_SIN15 = 3'd4;

  localparam signed [PZL_CPR_METRIC_W-1:0] METRIC_ONE = PZL_CPR_METRIC_ONE;
  localparam signed [PZL_CPR_METRIC_W-1:0] METRIC_MINUS_ONE = -PZL_CPR_METRIC_ONE;
  localparam signed [PZL_CPR_FD_DIFF_W-1:0] FD_MAX = (1 <<< (PZL_CPR_FD_W - 1)) - 1;
  localparam signed [PZL_CPR_FD_DIFF_W-1:0] FD_MIN = -(1 <<< (PZL_CPR_FD_W - 1));

  input wire clk;
  input wire [PZL_CPR_WRITE_STAGE:2] stage_enable;

  input wire [MOD_W-1:0] mod_s1;
  input wire [PZL_CPR_RING_SUM_W-1:0] ring_sum_s1;
  input wire [PZL_LOCK_CFG_W-1:0] clock_cfg_s1;
  input wire signed [PZL_CPR_METRIC_W-1:0] metric_s1;
  input wire lock_s1;
  input wire [PZL_CPR_ERR_W-1:0] prev_i_s1;
  input wire [PZL_CPR_ERR_W-1:0] prev_q_s1;
  input wire signed [PZL_DATA_W-1:0] z_i_s6;
  input wire signed [PZL_DATA_W-1:0] z_q_s6;

  input wire acq_s11;
  output wire signed [PZL_CPR_ERR_W-1:0] error_s11;
  output wire lock_s11;
  output wire lock_s14;
  output wire signed [PZL_CPR_METRIC_W-1:0] metric_s14;
  output wire [PZL_CPR_ERR_W-1:0] y_i_s14;
  output wire [PZL_CPR_ERR_W-1:0] y_q_s14;
  output reg [PZL_CPR_FD_W-1:0] w_i_s14;
  output reg [PZL_CPR_FD_W-1:0] w_q_s14;

  genvar stage;

  // the stages are gated here from clk on the unit's stage enables, so that the block's layout builds
  // its clock tree from one pin and times the paths between stages with their real skew
  wire [PZL_CPR_WRITE_STAGE:2] stage_clk;

  generate
    for (stage = 2; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_stage
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_enable[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  // carried fields
  wire [MOD_W-1:0] mod_pipe[1:PZL_CPR_DECIDE_STAGE];

  assign mod_pipe[1] = mod_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_DECIDE_STAGE; stage = stage + 1) begin : g_mod
      reg [MOD_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= mod_pipe[stage-1];
      end

      assign mod_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_RING_SUM_W-1:0] ring_sum_pipe[1:7];

  assign ring_sum_pipe[1] = ring_sum_s1;

  generate
    for (stage = 2; stage <= 7; stage = stage + 1) begin : g_ring_sum
      reg [PZL_CPR_RING_SUM_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= ring_sum_pipe[stage-1];
      end

      assign ring_sum_pipe[stage] = value;
    end
  endgenerate

  wire lock_pipe[1:PZL_CPR_LOCK_STAGE];

  assign lock_pipe[1] = lock_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_LOCK_STAGE; stage = stage + 1) begin : g_lock
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= lock_pipe[stage-1];
      end

      assign lock_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_ERR_W-1:0] prev_i_pipe[1:PZL_CPR_LOCK_STAGE];

  assign prev_i_pipe[1] = prev_i_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_LOCK_STAGE; stage = stage + 1) begin : g_prev_i
      reg [PZL_CPR_ERR_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= prev_i_pipe[stage-1];
      end

      assign prev_i_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_ERR_W-1:0] prev_q_pipe[1:PZL_CPR_LOCK_STAGE];

  assign prev_q_pipe[1] = prev_q_s1;

  generate
    for (stage = 2; stage <= PZL_CPR_LOCK_STAGE; stage = stage + 1) begin : g_prev_q
      reg [PZL_CPR_ERR_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= prev_q_pipe[stage-1];
      end

      assign prev_q_pipe[stage] = value;
    end
  endgenerate

  wire [2*PZL_LOCK_FIELD_W-1:0] threshold_pipe[1:PZL_CPR_LOCK_STAGE];

  assign threshold_pipe[1] = clock_cfg_s1[PZL_LOCK_ON_LSB+:2*PZL_LOCK_FIELD_W];

  generate
    for (stage = 2; stage <= PZL_CPR_LOCK_STAGE; stage = stage + 1) begin : g_threshold
      reg [2*PZL_LOCK_FIELD_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= threshold_pipe[stage-1];
      end

      assign threshold_pipe[stage] = value;
    end
  endgenerate

  // s1: metric decay and vote steps
  wire [PZL_LOCK_AVG_W-1:0] average_shift_s1 = clock_cfg_s1[PZL_LOCK_AVG_LSB+:PZL_LOCK_AVG_W];
  reg signed [PZL_CPR_METRIC_W-1:0] metric_s2;
  reg signed [PZL_CPR_METRIC_W-1:0] metric_decay_s2;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_plus_s2;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_minus_s2;

  always @(posedge stage_clk[2]) begin
    metric_s2       <= metric_s1;
    metric_decay_s2 <= metric_s1 >>> average_shift_s1;
    vote_plus_s2    <= METRIC_ONE >>> average_shift_s1;
    vote_minus_s2   <= METRIC_MINUS_ONE >>> average_shift_s1;
  end

  // s2: kept metric
  reg signed [PZL_CPR_METRIC_W-1:0] metric_kept_s3;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_plus_s3;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_minus_s3;

  always @(posedge stage_clk[3]) begin
    metric_kept_s3 <= metric_s2 - metric_decay_s2;
    vote_plus_s3   <= vote_plus_s2;
    vote_minus_s3  <= vote_minus_s2;
  end

  // s3: metric held until the vote
  wire signed [PZL_CPR_METRIC_W-1:0] metric_kept_pipe[3:PZL_CPR_LOCK_STAGE - 1];

  assign metric_kept_pipe[3] = metric_kept_s3;

  generate
    for (stage = 4; stage <= PZL_CPR_LOCK_STAGE - 1; stage = stage + 1) begin : g_metric_kept
      reg signed [PZL_CPR_METRIC_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= metric_kept_pipe[stage-1];
      end

      assign metric_kept_pipe[stage] = value;
    end
  endgenerate

  wire signed [PZL_CPR_METRIC_W-1:0] vote_plus_pipe[3:PZL_CPR_LOCK_STAGE - 1];

  assign vote_plus_pipe[3] = vote_plus_s3;

  generate
    for (stage = 4; stage <= PZL_CPR_LOCK_STAGE - 1; stage = stage + 1) begin : g_vote_plus
      reg signed [PZL_CPR_METRIC_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= vote_plus_pipe[stage-1];
      end

      assign vote_plus_pipe[stage] = value;
    end
  endgenerate

  wire signed [PZL_CPR_METRIC_W-1:0] vote_minus_pipe[3:PZL_CPR_LOCK_STAGE - 1];

  assign vote_minus_pipe[3] = vote_minus_s3;

  generate
    for (stage = 4; stage <= PZL_CPR_LOCK_STAGE - 1; stage = stage + 1) begin : g_vote_minus
      reg signed [PZL_CPR_METRIC_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= vote_minus_pipe[stage-1];
      end

      assign vote_minus_pipe[stage] = value;
    end
  endgenerate

  // s6: magnitudes, signs and squares
  reg [PZL_CPR_ABS_W-1:0] abs_i_s7;
  reg [PZL_CPR_ABS_W-1:0] abs_q_s7;
  reg [PZL_CPR_POWER_W-1:0] square_i_s7;
  reg [PZL_CPR_POWER_W-1:0] square_q_s7;

  wire signed [PZL_CPR_ABS_W-1:0] z_i_wide_s6 = {z_i_s6[PZL_DATA_W-1], z_i_s6};
  wire signed [PZL_CPR_ABS_W-1:0] z_q_wide_s6 = {z_q_s6[PZL_DATA_W-1], z_q_s6};
  wire signed [PZL_CPR_POWER_W-1:0] square_i_s6 = z_i_s6 * z_i_s6;
  wire signed [PZL_CPR_POWER_W-1:0] square_q_s6 = z_q_s6 * z_q_s6;

  always @(posedge stage_clk[7]) begin
    abs_i_s7    <= z_i_s6[PZL_DATA_W-1] ? -z_i_wide_s6 : z_i_wide_s6;
    abs_q_s7    <= z_q_s6[PZL_DATA_W-1] ? -z_q_wide_s6 : z_q_wide_s6;
    square_i_s7 <= square_i_s6;
    square_q_s7 <= square_q_s6;
  end

  wire sign_i_pipe[6:PZL_CPR_DECIDE_STAGE + 1];

  assign sign_i_pipe[6] = z_i_s6[PZL_DATA_W-1];

  generate
    for (stage = 7; stage <= PZL_CPR_DECIDE_STAGE + 1; stage = stage + 1) begin : g_sign_i
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= sign_i_pipe[stage-1];
      end

      assign sign_i_pipe[stage] = value;
    end
  endgenerate

  wire sign_q_pipe[6:PZL_CPR_DECIDE_STAGE + 1];

  assign sign_q_pipe[6] = z_q_s6[PZL_DATA_W-1];

  generate
    for (stage = 7; stage <= PZL_CPR_DECIDE_STAGE + 1; stage = stage + 1) begin : g_sign_q
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= sign_q_pipe[stage-1];
      end

      assign sign_q_pipe[stage] = value;
    end
  endgenerate

  // s7: fold, power, point products
  localparam [PRODUCT_W-1:0] POINT_VALUE_ONE = PZL_CPR_POINT_ONE;
  localparam [PRODUCT_W-1:0] POINT_VALUE_COS45 = PZL_CPR_POINT_COS45;
  localparam [PRODUCT_W-1:0] POINT_VALUE_COS15 = PZL_CPR_POINT_COS15;
  localparam [PRODUCT_W-1:0] POINT_VALUE_SIN15 = PZL_CPR_POINT_SIN15;

  reg [PZL_CPR_ABS_W-1:0] high_s8;
  reg [PZL_CPR_ABS_W-1:0] low_s8;
  reg i_dominant_s8;
  reg [PZL_CPR_POWER_W-1:0] power_s8;
  reg [PZL_CPR_RING_SQUARE_W-1:0] ring_square_s8;

  always @(posedge stage_clk[8]) begin
    high_s8        <= (abs_i_s7 >= abs_q_s7) ? abs_i_s7 : abs_q_s7;
    low_s8         <= (abs_i_s7 >= abs_q_s7) ? abs_q_s7 : abs_i_s7;
    i_dominant_s8  <= abs_i_s7 >= abs_q_s7;
    power_s8       <= square_i_s7 + square_q_s7;
    ring_square_s8 <= ring_sum_pipe[7] * ring_sum_pipe[7];
  end

  // products of both magnitudes with every point magnitude, held until the point is chosen
  wire [PRODUCT_W-1:0] point_i_pipe[7:PZL_CPR_DECIDE_STAGE+1][POINT_ONE:POINT_SIN15];
  wire [PRODUCT_W-1:0] point_q_pipe[7:PZL_CPR_DECIDE_STAGE+1][POINT_ONE:POINT_SIN15];

  assign point_i_pipe[7][POINT_ONE]   = abs_i_s7 * POINT_VALUE_ONE;
  assign point_i_pipe[7][POINT_COS45] = abs_i_s7 * POINT_VALUE_COS45;
  assign point_i_pipe[7][POINT_COS15] = abs_i_s7 * POINT_VALUE_COS15;
  assign point_i_pipe[7][POINT_SIN15] = abs_i_s7 * POINT_VALUE_SIN15;
  assign point_q_pipe[7][POINT_ONE]   = abs_q_s7 * POINT_VALUE_ONE;
  assign point_q_pipe[7][POINT_COS45] = abs_q_s7 * POINT_VALUE_COS45;
  assign point_q_pipe[7][POINT_COS15] = abs_q_s7 * POINT_VALUE_COS15;
  assign point_q_pipe[7][POINT_SIN15] = abs_q_s7 * POINT_VALUE_SIN15;

  generate
    for (stage = 8; stage <= PZL_CPR_DECIDE_STAGE + 1; stage = stage + 1) begin : g_point_stage
      reg [PRODUCT_W-1:0] value_i[POINT_ONE:POINT_SIN15];
      reg [PRODUCT_W-1:0] value_q[POINT_ONE:POINT_SIN15];

      always @(posedge stage_clk[stage]) begin
        value_i[POINT_ONE]   <= point_i_pipe[stage-1][POINT_ONE];
        value_i[POINT_COS45] <= point_i_pipe[stage-1][POINT_COS45];
        value_i[POINT_COS15] <= point_i_pipe[stage-1][POINT_COS15];
        value_i[POINT_SIN15] <= point_i_pipe[stage-1][POINT_SIN15];
        value_q[POINT_ONE]   <= point_q_pipe[stage-1][POINT_ONE];
        value_q[POINT_COS45] <= point_q_pipe[stage-1][POINT_COS45];
        value_q[POINT_COS15] <= point_q_pipe[stage-1][POINT_COS15];
        value_q[POINT_SIN15] <= point_q_pipe[stage-1][POINT_SIN15];
      end

      assign point_i_pipe[stage][POINT_ONE]   = value_i[POINT_ONE];
      assign point_i_pipe[stage][POINT_COS45] = value_i[POINT_COS45];
      assign point_i_pipe[stage][POINT_COS15] = value_i[POINT_COS15];
      assign point_i_pipe[stage][POINT_SIN15] = value_i[POINT_SIN15];
      assign point_q_pipe[stage][POINT_ONE]   = value_q[POINT_ONE];
      assign point_q_pipe[stage][POINT_COS45] = value_q[POINT_COS45];
      assign point_q_pipe[stage][POINT_COS15] = value_q[POINT_COS15];
      assign point_q_pipe[stage][POINT_SIN15] = value_q[POINT_SIN15];
    end
  endgenerate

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
  reg weak_s9;

  always @(posedge stage_clk[9]) begin
    low_scaled_s9 <= {low_s8, {PZL_CPR_SECTOR_SHIFT{1'b0}}};
    sector_34_s9  <= high_s8 * PZL_CPR_SECTOR_34;
    sector_51_s9  <= high_s8 * PZL_CPR_SECTOR_51;
    sector_106_s9 <= high_s8 * PZL_CPR_SECTOR_106;
    sector_148_s9 <= high_s8 * PZL_CPR_SECTOR_148;
    sector_171_s9 <= high_s8 * PZL_CPR_SECTOR_171;
    sector_196_s9 <= high_s8 * PZL_CPR_SECTOR_196;
    i_dominant_s9 <= i_dominant_s8;
    outer_s9      <= {power_s8, {PZL_CPR_RING_SHIFT{1'b0}}} >= {2'b00, ring_square_s8};
    weak_s9       <= power_s8 < PZL_CPR_WEAK_THRESHOLD;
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
    if (weak_s9) begin
      vote_s9 = 1'b0;
    end
  end

  reg [POINT_SEL_W-1:0] point_c_s10;
  reg [POINT_SEL_W-1:0] point_s_s10;
  reg vote_s10;
  reg detect_s10;
  reg weak_s10;

  always @(posedge stage_clk[10]) begin
    point_c_s10 <= point_c_s9;
    point_s_s10 <= point_s_s9;
    vote_s10    <= vote_s9;
    detect_s10  <= detect_s9;
    weak_s10    <= weak_s9;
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
  wire negate_s10 = sign_i_pipe[STAGE_10] ^ sign_q_pipe[STAGE_10];
  wire [PRODUCT_W-1:0] minuend_s10 = negate_s10 ? i_by_s_s10 : q_by_c_s10;
  wire [PRODUCT_W-1:0] subtrahend_s10 = negate_s10 ? q_by_c_s10 : i_by_s_s10;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PZL_CPR_STRIP_W-1:0] strip_i_s11;
  reg signed [PZL_CPR_STRIP_W-1:0] strip_q_s11;
  /* verilator lint_on UNUSEDSIGNAL */
  reg detect_s11;
  reg weak_s11;
  reg signed [PZL_CPR_METRIC_W-1:0] metric_next_s11;

  always @(posedge stage_clk[11]) begin
    strip_i_s11     <= i_by_c_s10 + q_by_s_s10;
    strip_q_s11     <= minuend_s10 - subtrahend_s10;
    detect_s11      <= detect_s10;
    weak_s11        <= weak_s10;
    metric_next_s11 <= metric_kept_pipe[STAGE_10] + (vote_s10 ? vote_plus_pipe[STAGE_10] : vote_minus_pipe[STAGE_10]);
  end

  // s11: phase error, detector products, lock
  wire signed [PZL_CPR_ERR_W-1:0] y_i_s11 = strip_i_s11[PZL_CPR_STRIP_W-1:PZL_CPR_POINT_SHIFT];
  wire signed [PZL_CPR_ERR_W-1:0] y_q_s11 = strip_q_s11[PZL_CPR_STRIP_W-1:PZL_CPR_POINT_SHIFT];
  wire signed [PZL_CPR_ERR_W-1:0] prev_i_s11 = prev_i_pipe[PZL_CPR_LOCK_STAGE];
  wire signed [PZL_CPR_ERR_W-1:0] prev_q_s11 = prev_q_pipe[PZL_CPR_LOCK_STAGE];
  wire [2*PZL_LOCK_FIELD_W-1:0] threshold_s11 = threshold_pipe[PZL_CPR_LOCK_STAGE];
  wire signed [PZL_CPR_METRIC_W-1:0] lock_on_level_s11 = {
    2'b00, threshold_s11[PZL_LOCK_ON_LSB+:PZL_LOCK_FIELD_W], {PZL_CPR_LOCK_SHIFT{1'b0}}
  };
  wire signed [PZL_CPR_METRIC_W-1:0] lock_off_level_s11 = {
    2'b00, threshold_s11[PZL_LOCK_OFF_LSB+:PZL_LOCK_FIELD_W], {PZL_CPR_LOCK_SHIFT{1'b0}}
  };
  wire lock_next_s11 = lock_pipe[PZL_CPR_LOCK_STAGE] ? (metric_next_s11 >= lock_off_level_s11)
                                                     : (metric_next_s11 >= lock_on_level_s11);

  // phase error, inner ring weighted up so that the outer ring alone cannot hold a 30 degree lock,
  // and by half as much once tracking to keep its noise out of the loop
  localparam INNER_W = PZL_CPR_ERR_W + PZL_CPR_INNER_SHIFT;
  localparam signed [INNER_W-1:0] INNER_MAX = (1 <<< (PZL_CPR_ERR_W - 1)) - 1;
  localparam signed [INNER_W-1:0] INNER_MIN = -(1 <<< (PZL_CPR_ERR_W - 1));

  wire signed [INNER_W-1:0] inner_acq_s11 = {y_q_s11, {PZL_CPR_INNER_SHIFT{1'b0}}};
  wire signed [INNER_W-1:0] inner_track_s11 = {
    {(PZL_CPR_INNER_SHIFT - PZL_CPR_TRACK_SHIFT) {y_q_s11[PZL_CPR_ERR_W-1]}},
    y_q_s11,
    {PZL_CPR_TRACK_SHIFT{1'b0}}
  };
  wire signed [INNER_W-1:0] inner_wide_s11 = acq_s11 ? inner_acq_s11 : inner_track_s11;
  reg signed [PZL_CPR_ERR_W-1:0] inner_error_s11;

  always @(*) begin
    if (inner_wide_s11 > INNER_MAX) begin
      inner_error_s11 = INNER_MAX[PZL_CPR_ERR_W-1:0];
    end else if (inner_wide_s11 < INNER_MIN) begin
      inner_error_s11 = INNER_MIN[PZL_CPR_ERR_W-1:0];
    end else begin
      inner_error_s11 = inner_wide_s11[PZL_CPR_ERR_W-1:0];
    end
  end

  wire frequency_use_s11 = detect_s11 && !weak_s11;

  assign error_s11 = weak_s11 ? {PZL_CPR_ERR_W{1'b0}} : (detect_s11 ? y_q_s11 : inner_error_s11);
  assign lock_s11  = lock_next_s11;

  // the detector terms are floored, so their low bits have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PZL_CPR_FD_PROD_W-1:0] cross_forward_s12;
  reg signed [PZL_CPR_FD_PROD_W-1:0] cross_backward_s12;
  reg signed [PZL_CPR_FD_PROD_W-1:0] dot_i_s12;
  reg signed [PZL_CPR_FD_PROD_W-1:0] dot_q_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg frequency_use_s12;
  reg frequency_use_s13;

  always @(posedge stage_clk[12]) begin
    cross_forward_s12  <= y_q_s11 * prev_i_s11;
    cross_backward_s12 <= y_i_s11 * prev_q_s11;
    dot_i_s12          <= y_i_s11 * prev_i_s11;
    dot_q_s12          <= y_q_s11 * prev_q_s11;
    frequency_use_s12  <= frequency_use_s11;
  end

  wire lock_out_pipe[PZL_CPR_LOCK_STAGE:PZL_CPR_WRITE_STAGE];

  assign lock_out_pipe[PZL_CPR_LOCK_STAGE] = lock_next_s11;

  generate
    for (stage = STAGE_12; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_lock_out
      reg value;

      always @(posedge stage_clk[stage]) begin
        value <= lock_out_pipe[stage-1];
      end

      assign lock_out_pipe[stage] = value;
    end
  endgenerate

  wire signed [PZL_CPR_METRIC_W-1:0] metric_out_pipe[PZL_CPR_LOCK_STAGE:PZL_CPR_WRITE_STAGE];

  assign metric_out_pipe[PZL_CPR_LOCK_STAGE] = metric_next_s11;

  generate
    for (stage = STAGE_12; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_metric_out
      reg signed [PZL_CPR_METRIC_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= metric_out_pipe[stage-1];
      end

      assign metric_out_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_ERR_W-1:0] y_i_pipe[PZL_CPR_LOCK_STAGE:PZL_CPR_WRITE_STAGE];

  assign y_i_pipe[PZL_CPR_LOCK_STAGE] = frequency_use_s11 ? y_i_s11 : {PZL_CPR_ERR_W{1'b0}};

  generate
    for (stage = STAGE_12; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_y_i
      reg [PZL_CPR_ERR_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= y_i_pipe[stage-1];
      end

      assign y_i_pipe[stage] = value;
    end
  endgenerate

  wire [PZL_CPR_ERR_W-1:0] y_q_pipe[PZL_CPR_LOCK_STAGE:PZL_CPR_WRITE_STAGE];

  assign y_q_pipe[PZL_CPR_LOCK_STAGE] = frequency_use_s11 ? y_q_s11 : {PZL_CPR_ERR_W{1'b0}};

  generate
    for (stage = STAGE_12; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin : g_y_q
      reg [PZL_CPR_ERR_W-1:0] value;

      always @(posedge stage_clk[stage]) begin
        value <= y_q_pipe[stage-1];
      end

      assign y_q_pipe[stage] = value;
    end
  endgenerate

  // s12: differential product sums
  function signed [PZL_CPR_FD_DIFF_W-1:0] floor_product;
    input signed [PZL_CPR_FD_PROD_W-1:0] product;
    begin
      floor_product = {product[PZL_CPR_FD_PROD_W-1], product[PZL_CPR_FD_PROD_W-1:PZL_CPR_FD_SHIFT]};
    end
  endfunction

  reg signed [PZL_CPR_FD_DIFF_W-1:0] w_i_sum_s13;
  reg signed [PZL_CPR_FD_DIFF_W-1:0] w_q_sum_s13;

  always @(posedge stage_clk[13]) begin
    w_i_sum_s13       <= floor_product(dot_i_s12) + floor_product(dot_q_s12);
    w_q_sum_s13       <= floor_product(cross_forward_s12) - floor_product(cross_backward_s12);
    frequency_use_s13 <= frequency_use_s12;
  end

  // s13: saturation
  function [PZL_CPR_FD_W-1:0] saturate_fd;
    input signed [PZL_CPR_FD_DIFF_W-1:0] value;
    begin
      if (value > FD_MAX) begin
        saturate_fd = FD_MAX[PZL_CPR_FD_W-1:0];
      end else if (value < FD_MIN) begin
        saturate_fd = FD_MIN[PZL_CPR_FD_W-1:0];
      end else begin
        saturate_fd = value[PZL_CPR_FD_W-1:0];
      end
    end
  endfunction

  always @(posedge stage_clk[PZL_CPR_WRITE_STAGE]) begin
    if (!frequency_use_s13) begin
      w_i_s14 <= {PZL_CPR_FD_W{1'b0}};
      w_q_s14 <= {PZL_CPR_FD_W{1'b0}};
    end else begin
      w_i_s14 <= saturate_fd(w_i_sum_s13);
      w_q_s14 <= saturate_fd(w_q_sum_s13);
    end
  end

  assign lock_s14   = lock_out_pipe[PZL_CPR_WRITE_STAGE];
  assign metric_s14 = metric_out_pipe[PZL_CPR_WRITE_STAGE];
  assign y_i_s14    = y_i_pipe[PZL_CPR_WRITE_STAGE];
  assign y_q_s14    = y_q_pipe[PZL_CPR_WRITE_STAGE];

endmodule
