module pzl_cpr_detect (
    clk,
    mod_s1,
    ring_sum_s1,
    clock_cfg_s1,
    metric_s1,
    lock_s1,
    prev_i_s1,
    prev_q_s1,
    z_i_s6,
    z_q_s6,
    error_s11,
    lock_s11,
    lock_s14,
    metric_s14,
    y_i_s14,
    y_q_s14,
    fd_s14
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

  input wire [MOD_W-1:0] mod_s1;
  input wire [PZL_CPR_RING_SUM_W-1:0] ring_sum_s1;
  input wire [PZL_LOCK_CFG_W-1:0] clock_cfg_s1;
  input wire signed [PZL_CPR_METRIC_W-1:0] metric_s1;
  input wire lock_s1;
  input wire [PZL_CPR_ERR_W-1:0] prev_i_s1;
  input wire [PZL_CPR_ERR_W-1:0] prev_q_s1;
  input wire signed [PZL_DATA_W-1:0] z_i_s6;
  input wire signed [PZL_DATA_W-1:0] z_q_s6;

  output wire signed [PZL_CPR_ERR_W-1:0] error_s11;
  output wire lock_s11;
  output wire lock_s14;
  output wire signed [PZL_CPR_METRIC_W-1:0] metric_s14;
  output wire [PZL_CPR_ERR_W-1:0] y_i_s14;
  output wire [PZL_CPR_ERR_W-1:0] y_q_s14;
  output reg [PZL_CPR_FD_W-1:0] fd_s14;

  // carried fields
  reg [MOD_W-1:0] mod_pipe[2:PZL_CPR_DECIDE_STAGE];
  reg [PZL_CPR_RING_SUM_W-1:0] ring_sum_pipe[2:7];
  reg lock_pipe[2:PZL_CPR_LOCK_STAGE];
  reg [PZL_CPR_ERR_W-1:0] prev_i_pipe[2:PZL_CPR_LOCK_STAGE];
  reg [PZL_CPR_ERR_W-1:0] prev_q_pipe[2:PZL_CPR_LOCK_STAGE];
  reg [2*PZL_LOCK_FIELD_W-1:0] threshold_pipe[2:PZL_CPR_LOCK_STAGE];

  always @(posedge clk) begin : carried_fields
    integer stage;
    mod_pipe[2]       <= mod_s1;
    ring_sum_pipe[2]  <= ring_sum_s1;
    lock_pipe[2]      <= lock_s1;
    prev_i_pipe[2]    <= prev_i_s1;
    prev_q_pipe[2]    <= prev_q_s1;
    threshold_pipe[2] <= clock_cfg_s1[PZL_LOCK_ON_LSB+:2*PZL_LOCK_FIELD_W];
    for (stage = 3; stage <= PZL_CPR_DECIDE_STAGE; stage = stage + 1) begin
      mod_pipe[stage] <= mod_pipe[stage-1];
    end
    for (stage = 3; stage <= 7; stage = stage + 1) begin
      ring_sum_pipe[stage] <= ring_sum_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_LOCK_STAGE; stage = stage + 1) begin
      lock_pipe[stage]      <= lock_pipe[stage-1];
      prev_i_pipe[stage]    <= prev_i_pipe[stage-1];
      prev_q_pipe[stage]    <= prev_q_pipe[stage-1];
      threshold_pipe[stage] <= threshold_pipe[stage-1];
    end
  end

  // s1: metric decay and vote steps
  wire [PZL_LOCK_AVG_W-1:0] average_shift_s1 = clock_cfg_s1[PZL_LOCK_AVG_LSB+:PZL_LOCK_AVG_W];
  reg signed [PZL_CPR_METRIC_W-1:0] metric_s2;
  reg signed [PZL_CPR_METRIC_W-1:0] metric_decay_s2;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_plus_s2;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_minus_s2;

  always @(posedge clk) begin
    metric_s2       <= metric_s1;
    metric_decay_s2 <= metric_s1 >>> average_shift_s1;
    vote_plus_s2    <= METRIC_ONE >>> average_shift_s1;
    vote_minus_s2   <= METRIC_MINUS_ONE >>> average_shift_s1;
  end

  // s2: kept metric
  reg signed [PZL_CPR_METRIC_W-1:0] metric_kept_s3;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_plus_s3;
  reg signed [PZL_CPR_METRIC_W-1:0] vote_minus_s3;

  always @(posedge clk) begin
    metric_kept_s3 <= metric_s2 - metric_decay_s2;
    vote_plus_s3   <= vote_plus_s2;
    vote_minus_s3  <= vote_minus_s2;
  end

  // s3: metric held until the vote
  reg signed [PZL_CPR_METRIC_W-1:0] metric_kept_pipe[4:PZL_CPR_LOCK_STAGE-1];
  reg signed [PZL_CPR_METRIC_W-1:0] vote_plus_pipe[4:PZL_CPR_LOCK_STAGE-1];
  reg signed [PZL_CPR_METRIC_W-1:0] vote_minus_pipe[4:PZL_CPR_LOCK_STAGE-1];

  always @(posedge clk) begin : metric_pipes
    integer stage;
    metric_kept_pipe[4] <= metric_kept_s3;
    vote_plus_pipe[4]   <= vote_plus_s3;
    vote_minus_pipe[4]  <= vote_minus_s3;
    for (stage = 5; stage <= PZL_CPR_LOCK_STAGE - 1; stage = stage + 1) begin
      metric_kept_pipe[stage] <= metric_kept_pipe[stage-1];
      vote_plus_pipe[stage]   <= vote_plus_pipe[stage-1];
      vote_minus_pipe[stage]  <= vote_minus_pipe[stage-1];
    end
  end

  // s6: magnitudes, signs and squares
  reg [PZL_CPR_ABS_W-1:0] abs_i_s7;
  reg [PZL_CPR_ABS_W-1:0] abs_q_s7;
  reg [PZL_CPR_POWER_W-1:0] square_i_s7;
  reg [PZL_CPR_POWER_W-1:0] square_q_s7;
  reg sign_pipe_i[7:PZL_CPR_DECIDE_STAGE+1];
  reg sign_pipe_q[7:PZL_CPR_DECIDE_STAGE+1];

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
    for (stage = 8; stage <= PZL_CPR_DECIDE_STAGE + 1; stage = stage + 1) begin
      sign_pipe_i[stage] <= sign_pipe_i[stage-1];
      sign_pipe_q[stage] <= sign_pipe_q[stage-1];
    end
  end

  // s7: fold, power, point products
  reg [PZL_CPR_ABS_W-1:0] high_s8;
  reg [PZL_CPR_ABS_W-1:0] low_s8;
  reg i_dominant_s8;
  reg [PZL_CPR_POWER_W-1:0] power_s8;
  reg [PZL_CPR_RING_SQUARE_W-1:0] ring_square_s8;
  reg [PRODUCT_W-1:0] point_i_pipe[8:PZL_CPR_DECIDE_STAGE+1][POINT_ONE:POINT_SIN15];
  reg [PRODUCT_W-1:0] point_q_pipe[8:PZL_CPR_DECIDE_STAGE+1][POINT_ONE:POINT_SIN15];

  always @(posedge clk) begin : point_products
    integer stage;
    high_s8                      <= (abs_i_s7 >= abs_q_s7) ? abs_i_s7 : abs_q_s7;
    low_s8                       <= (abs_i_s7 >= abs_q_s7) ? abs_q_s7 : abs_i_s7;
    i_dominant_s8                <= abs_i_s7 >= abs_q_s7;
    power_s8                     <= square_i_s7 + square_q_s7;
    ring_square_s8               <= ring_sum_pipe[7] * ring_sum_pipe[7];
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
  reg weak_s9;

  always @(posedge clk) begin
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

  always @(posedge clk) begin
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
  wire negate_s10 = sign_pipe_i[STAGE_10] ^ sign_pipe_q[STAGE_10];
  wire [PRODUCT_W-1:0] minuend_s10 = negate_s10 ? i_by_s_s10 : q_by_c_s10;
  wire [PRODUCT_W-1:0] subtrahend_s10 = negate_s10 ? q_by_c_s10 : i_by_s_s10;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PZL_CPR_STRIP_W-1:0] strip_i_s11;
  reg signed [PZL_CPR_STRIP_W-1:0] strip_q_s11;
  /* verilator lint_on UNUSEDSIGNAL */
  reg detect_s11;
  reg weak_s11;
  reg signed [PZL_CPR_METRIC_W-1:0] metric_next_s11;

  always @(posedge clk) begin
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

  // phase error, inner ring weighted up so that the outer ring alone cannot hold a 30 degree lock
  localparam INNER_W = PZL_CPR_ERR_W + PZL_CPR_INNER_SHIFT;
  localparam signed [INNER_W-1:0] INNER_MAX = (1 <<< (PZL_CPR_ERR_W - 1)) - 1;
  localparam signed [INNER_W-1:0] INNER_MIN = -(1 <<< (PZL_CPR_ERR_W - 1));

  wire signed [INNER_W-1:0] inner_wide_s11 = {y_q_s11, {PZL_CPR_INNER_SHIFT{1'b0}}};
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
  reg signed [PZL_CPR_FD_PROD_W-1:0] fd_forward_s12;
  reg signed [PZL_CPR_FD_PROD_W-1:0] fd_backward_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg lock_pipe_out[STAGE_12:PZL_CPR_WRITE_STAGE];
  reg signed [PZL_CPR_METRIC_W-1:0] metric_pipe_out[STAGE_12:PZL_CPR_WRITE_STAGE];
  reg [PZL_CPR_ERR_W-1:0] y_i_pipe[STAGE_12:PZL_CPR_WRITE_STAGE];
  reg [PZL_CPR_ERR_W-1:0] y_q_pipe[STAGE_12:PZL_CPR_WRITE_STAGE];
  reg frequency_use_s12;
  reg frequency_use_s13;

  always @(posedge clk) begin : detector_products
    integer stage;
    fd_forward_s12                     <= y_q_s11 * prev_i_s11;
    fd_backward_s12                    <= y_i_s11 * prev_q_s11;
    lock_pipe_out[STAGE_12]   <= lock_next_s11;
    metric_pipe_out[STAGE_12] <= metric_next_s11;
    y_i_pipe[STAGE_12]        <= frequency_use_s11 ? y_i_s11 : {PZL_CPR_ERR_W{1'b0}};
    y_q_pipe[STAGE_12]        <= frequency_use_s11 ? y_q_s11 : {PZL_CPR_ERR_W{1'b0}};
    frequency_use_s12                  <= frequency_use_s11;
    for (stage = STAGE_12 + 1; stage <= PZL_CPR_WRITE_STAGE; stage = stage + 1) begin
      lock_pipe_out[stage]   <= lock_pipe_out[stage-1];
      metric_pipe_out[stage] <= metric_pipe_out[stage-1];
      y_i_pipe[stage]        <= y_i_pipe[stage-1];
      y_q_pipe[stage]        <= y_q_pipe[stage-1];
    end
  end

  // s12: detector difference
  wire signed [PZL_CPR_FD_DIFF_W-1:0] fd_forward_floor_s12 = {
    fd_forward_s12[PZL_CPR_FD_PROD_W-1], fd_forward_s12[PZL_CPR_FD_PROD_W-1:PZL_CPR_FD_SHIFT]
  };
  wire signed [PZL_CPR_FD_DIFF_W-1:0] fd_backward_floor_s12 = {
    fd_backward_s12[PZL_CPR_FD_PROD_W-1], fd_backward_s12[PZL_CPR_FD_PROD_W-1:PZL_CPR_FD_SHIFT]
  };
  reg signed [PZL_CPR_FD_DIFF_W-1:0] fd_diff_s13;

  always @(posedge clk) begin
    fd_diff_s13       <= fd_forward_floor_s12 - fd_backward_floor_s12;
    frequency_use_s13 <= frequency_use_s12;
  end

  // s13: detector saturation
  always @(posedge clk) begin
    if (!frequency_use_s13) begin
      fd_s14 <= {PZL_CPR_FD_W{1'b0}};
    end else if (fd_diff_s13 > FD_MAX) begin
      fd_s14 <= FD_MAX[PZL_CPR_FD_W-1:0];
    end else if (fd_diff_s13 < FD_MIN) begin
      fd_s14 <= FD_MIN[PZL_CPR_FD_W-1:0];
    end else begin
      fd_s14 <= fd_diff_s13[PZL_CPR_FD_W-1:0];
    end
  end

  assign lock_s14   = lock_pipe_out[PZL_CPR_WRITE_STAGE];
  assign metric_s14 = metric_pipe_out[PZL_CPR_WRITE_STAGE];
  assign y_i_s14    = y_i_pipe[PZL_CPR_WRITE_STAGE];
  assign y_q_s14    = y_q_pipe[PZL_CPR_WRITE_STAGE];

endmodule
