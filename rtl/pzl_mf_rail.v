module pzl_mf_rail (
    clk,
    rst_n,
    mf_valid_s0,
    mf_first_s0,
    mf_sample_s0,
    mf_history_s1,
    mf_history_s2,
    mf_coef_s3,
    mf_filtered_s12
);

  // the build parameter is passed to every layout block, the rail itself holds no per-carrier state
  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CARRIERS = 32;
  /* verilator lint_on UNUSEDPARAM */

  `include "pzl_defs.vh"
  `include "pzl_mf_defs.vh"

  localparam LAST_STAGE = 11;

  localparam signed [PZL_MF_ACC_W-1:0] OUT_MAX = (1 << (PZL_DATA_W - 1)) - 1;
  localparam signed [PZL_MF_ACC_W-1:0] OUT_MIN = -(1 << (PZL_DATA_W - 1));

  input wire clk;
  input wire rst_n;
  input wire mf_valid_s0;
  input wire mf_first_s0;
  input wire [PZL_IQ_W-1:0] mf_sample_s0;
  input wire [PZL_MF_HIST_W-1:0] mf_history_s1;
  output wire [PZL_MF_HIST_W-1:0] mf_history_s2;
  input wire [PZL_MF_SET_BITS-1:0] mf_coef_s3;
  output wire [PZL_DATA_W-1:0] mf_filtered_s12;

  genvar tap;

  // stage valids
  reg [LAST_STAGE:1] mf_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_valid_q <= {LAST_STAGE{1'b0}};
    end else begin
      mf_valid_q <= {mf_valid_q[LAST_STAGE-1:1], mf_valid_s0};
    end
  end

  // stage clocks, each opened by the token that enters the stage
  wire [LAST_STAGE:0] mf_stage_load = {mf_valid_q, mf_valid_s0};
  wire [LAST_STAGE:0] mf_stage_clk;

  genvar stage;

  generate
    for (stage = 0; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_gate (
          .clk        (clk),
          .enable     (mf_stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (mf_stage_clk[stage])
      );
    end
  endgenerate

  // history from the shared array in pzl_mf
  reg mf_first_s1;
  reg [PZL_IQ_W-1:0] mf_sample_s1;

  always @(posedge mf_stage_clk[0]) begin
    mf_first_s1 <= mf_first_s0;
    mf_sample_s1 <= mf_sample_s0;
  end

  // window, newest sample in the low bits
  reg [PZL_MF_WINDOW_W-1:0] mf_window_s2;

  always @(posedge mf_stage_clk[1]) begin
    mf_window_s2 <= {mf_first_s1 ? {PZL_MF_HIST_W{1'b0}} : mf_history_s1, mf_sample_s1};
  end

  assign mf_history_s2 = mf_window_s2[PZL_MF_HIST_W-1:0];

  // symmetric pre-add
  reg [PZL_MF_PREADD_W*PZL_NUM_COEF-1:0] mf_preadd_s3;

  generate
    for (tap = 0; tap < PZL_NUM_COEF; tap = tap + 1) begin : g_preadd
      wire signed [PZL_IQ_W-1:0] near_sample;
      wire signed [PZL_MF_PREADD_W-1:0] pair_sum;

      assign near_sample = mf_window_s2[tap*PZL_IQ_W+:PZL_IQ_W];

      if (tap == PZL_MF_CENTRE) begin : g_centre
        assign pair_sum = {near_sample[PZL_IQ_W-1], near_sample};
      end else begin : g_pair
        wire signed [PZL_IQ_W-1:0] far_sample;
        assign far_sample = mf_window_s2[(PZL_NUM_TAPS-1-tap)*PZL_IQ_W+:PZL_IQ_W];
        assign pair_sum = near_sample + far_sample;
      end

      always @(posedge mf_stage_clk[2]) begin
        mf_preadd_s3[tap*PZL_MF_PREADD_W+:PZL_MF_PREADD_W] <= pair_sum;
      end
    end
  endgenerate

  // products, each losing its lowest bit
  reg [PZL_MF_TERM_W*PZL_NUM_COEF-1:0] mf_term_s4;

  generate
    for (tap = 0; tap < PZL_NUM_COEF; tap = tap + 1) begin : g_product
      wire signed [PZL_MF_PREADD_W-1:0] pair_sum;
      wire signed [PZL_COEF_W-1:0] coefficient;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PZL_MF_PRODUCT_W-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */

      assign pair_sum = mf_preadd_s3[tap*PZL_MF_PREADD_W+:PZL_MF_PREADD_W];
      assign coefficient = mf_coef_s3[tap*PZL_COEF_W+:PZL_COEF_W];
      assign product = pair_sum * coefficient;

      always @(posedge mf_stage_clk[3]) begin
        mf_term_s4[tap*PZL_MF_TERM_W+:PZL_MF_TERM_W] <= product[PZL_MF_PRODUCT_W-1:1];
      end
    end
  endgenerate

  // adder tree, 21 to 11
  reg [PZL_MF_SUM1_W*PZL_MF_SUM1_N-1:0] mf_sum1_s5;

  generate
    for (tap = 0; tap < PZL_MF_SUM1_N; tap = tap + 1) begin : g_sum1
      wire signed [PZL_MF_TERM_W-1:0] left;
      wire signed [PZL_MF_SUM1_W-1:0] sum;

      assign left = mf_term_s4[(2*tap)*PZL_MF_TERM_W+:PZL_MF_TERM_W];

      if (2 * tap + 1 < PZL_NUM_COEF) begin : g_add
        wire signed [PZL_MF_TERM_W-1:0] right;
        assign right = mf_term_s4[(2*tap+1)*PZL_MF_TERM_W+:PZL_MF_TERM_W];
        assign sum = left + right;
      end else begin : g_pass
        assign sum = {left[PZL_MF_TERM_W-1], left};
      end

      always @(posedge mf_stage_clk[4]) begin
        mf_sum1_s5[tap*PZL_MF_SUM1_W+:PZL_MF_SUM1_W] <= sum;
      end
    end
  endgenerate

  // 11 to 6
  reg [PZL_MF_SUM2_W*PZL_MF_SUM2_N-1:0] mf_sum2_s6;

  generate
    for (tap = 0; tap < PZL_MF_SUM2_N; tap = tap + 1) begin : g_sum2
      wire signed [PZL_MF_SUM1_W-1:0] left;
      wire signed [PZL_MF_SUM2_W-1:0] sum;

      assign left = mf_sum1_s5[(2*tap)*PZL_MF_SUM1_W+:PZL_MF_SUM1_W];

      if (2 * tap + 1 < PZL_MF_SUM1_N) begin : g_add
        wire signed [PZL_MF_SUM1_W-1:0] right;
        assign right = mf_sum1_s5[(2*tap+1)*PZL_MF_SUM1_W+:PZL_MF_SUM1_W];
        assign sum = left + right;
      end else begin : g_pass
        assign sum = {left[PZL_MF_SUM1_W-1], left};
      end

      always @(posedge mf_stage_clk[5]) begin
        mf_sum2_s6[tap*PZL_MF_SUM2_W+:PZL_MF_SUM2_W] <= sum;
      end
    end
  endgenerate

  // 6 to 3
  reg [PZL_MF_SUM3_W*PZL_MF_SUM3_N-1:0] mf_sum3_s7;

  generate
    for (tap = 0; tap < PZL_MF_SUM3_N; tap = tap + 1) begin : g_sum3
      wire signed [PZL_MF_SUM2_W-1:0] left;
      wire signed [PZL_MF_SUM2_W-1:0] right;
      wire signed [PZL_MF_SUM3_W-1:0] sum;

      assign left = mf_sum2_s6[(2*tap)*PZL_MF_SUM2_W+:PZL_MF_SUM2_W];
      assign right = mf_sum2_s6[(2*tap+1)*PZL_MF_SUM2_W+:PZL_MF_SUM2_W];
      assign sum = left + right;

      always @(posedge mf_stage_clk[6]) begin
        mf_sum3_s7[tap*PZL_MF_SUM3_W+:PZL_MF_SUM3_W] <= sum;
      end
    end
  endgenerate

  // 3 to 2 and 2 to 1
  wire signed [PZL_MF_SUM3_W-1:0] mf_sum3_0_s7;
  wire signed [PZL_MF_SUM3_W-1:0] mf_sum3_1_s7;
  wire signed [PZL_MF_SUM3_W-1:0] mf_sum3_2_s7;
  reg signed [PZL_MF_ACC_W-1:0] mf_sum4_0_s8;
  reg signed [PZL_MF_ACC_W-1:0] mf_sum4_1_s8;
  reg signed [PZL_MF_ACC_W-1:0] mf_acc_s9;

  assign mf_sum3_0_s7 = mf_sum3_s7[0*PZL_MF_SUM3_W+:PZL_MF_SUM3_W];
  assign mf_sum3_1_s7 = mf_sum3_s7[1*PZL_MF_SUM3_W+:PZL_MF_SUM3_W];
  assign mf_sum3_2_s7 = mf_sum3_s7[2*PZL_MF_SUM3_W+:PZL_MF_SUM3_W];

  always @(posedge mf_stage_clk[7]) begin
    mf_sum4_0_s8 <= mf_sum3_0_s7 + mf_sum3_1_s7;
    mf_sum4_1_s8 <= {mf_sum3_2_s7[PZL_MF_SUM3_W-1], mf_sum3_2_s7};
  end

  always @(posedge mf_stage_clk[8]) begin
    mf_acc_s9 <= mf_sum4_0_s8 + mf_sum4_1_s8;
  end

  // round, shift and saturate to Q1.15
  reg signed [PZL_MF_ACC_W-1:0] mf_rounded_s10;
  reg [PZL_DATA_W-1:0] mf_saturated_s11;
  reg [PZL_DATA_W-1:0] mf_filtered_q;

  wire signed [PZL_MF_ACC_W-1:0] mf_shifted_s10;

  assign mf_shifted_s10 = mf_rounded_s10 >>> PZL_MF_OUT_SHIFT;

  always @(posedge mf_stage_clk[9]) begin
    mf_rounded_s10 <= mf_acc_s9 + PZL_MF_ROUND;
  end

  always @(posedge mf_stage_clk[10]) begin
    mf_saturated_s11 <= (mf_shifted_s10 > OUT_MAX) ? OUT_MAX[PZL_DATA_W-1:0] :
                        (mf_shifted_s10 < OUT_MIN) ? OUT_MIN[PZL_DATA_W-1:0] :
                        mf_shifted_s10[PZL_DATA_W-1:0];
  end

  always @(posedge mf_stage_clk[11]) begin
    mf_filtered_q <= mf_saturated_s11;
  end

  assign mf_filtered_s12 = mf_filtered_q;

endmodule
