module pzl_cpr_loop (
    clk,
    rst_n,
    valid_s0,
    slot_s0,
    first_s0,
    gain_s1,
    cacq_s1,
    error_s11,
    lock_s12,
    write_s14,
    slot_s14,
    lock_s14,
    metric_s14,
    y_i_s14,
    y_q_s14,
    fd_s14,
    phase_s1,
    metric_s1,
    lock_s1,
    prev_i_s1,
    prev_q_s1,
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

  input wire clk;
  input wire rst_n;

  input wire valid_s0;
  input wire [SLOT_W-1:0] slot_s0;
  input wire first_s0;
  input wire [PZL_CPR_GAIN_W-1:0] gain_s1;
  input wire [PZL_CPR_CACQ_W-1:0] cacq_s1;
  input wire signed [PZL_CPR_ERR_W-1:0] error_s11;
  input wire lock_s12;
  input wire write_s14;
  input wire [SLOT_W-1:0] slot_s14;
  input wire lock_s14;
  input wire [PZL_CPR_METRIC_W-1:0] metric_s14;
  input wire [PZL_CPR_ERR_W-1:0] y_i_s14;
  input wire [PZL_CPR_ERR_W-1:0] y_q_s14;
  input wire [PZL_CPR_FD_W-1:0] fd_s14;

  output reg [PZL_CPR_PHASE_W-1:0] phase_s1;
  output reg signed [PZL_CPR_METRIC_W-1:0] metric_s1;
  output reg lock_s1;
  output reg [PZL_CPR_ERR_W-1:0] prev_i_s1;
  output reg [PZL_CPR_ERR_W-1:0] prev_q_s1;
  output reg [PZL_CPR_FREQ_W*NUM_CARRIERS-1:0] freq_state;
  output reg [NUM_CARRIERS-1:0] lock_state;
  output reg [NUM_CARRIERS-1:0] acq_state;

  // per-carrier state
  reg [ PZL_CPR_PHASE_W*NUM_CARRIERS-1:0] phase_state;
  reg [PZL_CPR_METRIC_W*NUM_CARRIERS-1:0] metric_state;
  reg [ PZL_CPR_COUNT_W*NUM_CARRIERS-1:0] count_state;
  reg [   PZL_CPR_ERR_W*NUM_CARRIERS-1:0] prev_i_state;
  reg [   PZL_CPR_ERR_W*NUM_CARRIERS-1:0] prev_q_state;
  reg [    PZL_CPR_FD_W*NUM_CARRIERS-1:0] fd_state;

  // state read, first starts from the initial state
  reg        [ PZL_CPR_FREQ_W-1:0] freq_s1;
  reg                              acq_s1;
  reg        [PZL_CPR_COUNT_W-1:0] count_s1;
  reg signed [   PZL_CPR_FD_W-1:0] fd_s1;

  always @(posedge clk) begin
    if (valid_s0) begin
      phase_s1  <= first_s0 ? {PZL_CPR_PHASE_W{1'b0}} : phase_state[slot_s0*PZL_CPR_PHASE_W+:PZL_CPR_PHASE_W];
      freq_s1   <= first_s0 ? {PZL_CPR_FREQ_W{1'b0}} : freq_state[slot_s0*PZL_CPR_FREQ_W+:PZL_CPR_FREQ_W];
      metric_s1 <= first_s0 ? {PZL_CPR_METRIC_W{1'b0}} : metric_state[slot_s0*PZL_CPR_METRIC_W+:PZL_CPR_METRIC_W];
      lock_s1   <= first_s0 ? 1'b0 : lock_state[slot_s0];
      acq_s1    <= first_s0 ? 1'b1 : acq_state[slot_s0];
      count_s1  <= first_s0 ? {PZL_CPR_COUNT_W{1'b0}} : count_state[slot_s0*PZL_CPR_COUNT_W+:PZL_CPR_COUNT_W];
      prev_i_s1 <= first_s0 ? {PZL_CPR_ERR_W{1'b0}} : prev_i_state[slot_s0*PZL_CPR_ERR_W+:PZL_CPR_ERR_W];
      prev_q_s1 <= first_s0 ? {PZL_CPR_ERR_W{1'b0}} : prev_q_state[slot_s0*PZL_CPR_ERR_W+:PZL_CPR_ERR_W];
      fd_s1     <= first_s0 ? {PZL_CPR_FD_W{1'b0}} : fd_state[slot_s0*PZL_CPR_FD_W+:PZL_CPR_FD_W];
    end
  end

  // carried fields
  reg [PZL_CPR_PHASE_W-1:0] phase_pipe[2:PZL_CPR_WRITE_STAGE-1];
  reg [PZL_CPR_FREQ_W-1:0] freq_pipe[2:3];
  reg acq_pipe[2:PZL_CPR_WRITE_STAGE-1];
  reg [PZL_CPR_COUNT_W-1:0] count_pipe[2:PZL_CPR_OUT_STAGE];
  reg [PZL_CPR_GAIN_W-1:0] gain_pipe[2:PZL_CPR_OUT_STAGE];
  reg [PZL_CPR_CACQ_W-1:0] cacq_pipe[2:PZL_CPR_WRITE_STAGE-1];

  always @(posedge clk) begin : carried_fields
    integer stage;
    phase_pipe[2] <= phase_s1;
    freq_pipe[2]  <= freq_s1;
    acq_pipe[2]   <= acq_s1;
    count_pipe[2] <= count_s1;
    gain_pipe[2]  <= gain_s1;
    cacq_pipe[2]  <= cacq_s1;
    freq_pipe[3]  <= freq_pipe[2];
    for (stage = 3; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin
      phase_pipe[stage] <= phase_pipe[stage-1];
      acq_pipe[stage]   <= acq_pipe[stage-1];
      cacq_pipe[stage]  <= cacq_pipe[stage-1];
    end
    for (stage = 3; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin
      count_pipe[stage] <= count_pipe[stage-1];
      gain_pipe[stage]  <= gain_pipe[stage-1];
    end
  end

  // s1: frequency detector gain
  wire [PZL_GAIN_MANT_W-1:0] fll_mant_s1 = acq_s1 ? cacq_s1[0+:PZL_GAIN_MANT_W] : {PZL_GAIN_MANT_W{1'b0}};
  reg signed [PZL_CPR_FLL_TERM_W-1:0] fll_product_s2;

  always @(posedge clk) begin
    fll_product_s2 <= fd_s1 * $signed({1'b0, fll_mant_s1});
  end

  // s2: frequency term shift
  wire [PZL_GAIN_SHIFT_W-1:0] fll_shift_s2 = cacq_pipe[2][CACQ_SHIFT_LSB+:PZL_GAIN_SHIFT_W];
  wire signed [PZL_CPR_FLL_WIDE_W-1:0] fll_wide_s2 = {fll_product_s2, {PZL_CPR_FLL_OFFSET{1'b0}}};
  // the term wraps modulo 2^32 like the frequency
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_CPR_FLL_WIDE_W-1:0] fll_shifted_s2 = fll_wide_s2 >>> fll_shift_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PZL_CPR_FREQ_W-1:0] fll_term_s3;

  always @(posedge clk) begin
    fll_term_s3 <= fll_shifted_s2[PZL_CPR_FREQ_W-1:0];
  end

  // s3: frequency term added
  reg [PZL_CPR_FREQ_W-1:0] freq_early_pipe[4:PZL_CPR_WRITE_STAGE-1];

  always @(posedge clk) begin : early_frequency
    integer stage;
    freq_early_pipe[4] <= freq_pipe[3] + fll_term_s3;
    for (stage = 5; stage <= PZL_CPR_WRITE_STAGE - 1; stage = stage + 1) begin
      freq_early_pipe[stage] <= freq_early_pipe[stage-1];
    end
  end

  // s11: loop gain products
  wire [PZL_GAIN_MANT_W-1:0] kp_mant_s11 = gain_pipe[11][0+:PZL_GAIN_MANT_W];
  wire [PZL_GAIN_MANT_W-1:0] ki_mant_s11 = gain_pipe[11][PZL_GAIN_MANT_W+PZL_GAIN_SHIFT_W+:PZL_GAIN_MANT_W];
  reg signed [PZL_CPR_TERM_W-1:0] kp_product_s12;
  reg signed [PZL_CPR_TERM_W-1:0] ki_product_s12;

  always @(posedge clk) begin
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
  wire acq_s12 = acq_pipe[12];
  wire [PZL_GAIN_MANT_W-1:0] fll_mant_s12 = cacq_pipe[12][0+:PZL_GAIN_MANT_W];
  wire [PZL_CPR_INTERVAL_W-1:0] interval_s12 = acq_s12 ? cacq_pipe[12][CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W]
                                                       : cacq_pipe[12][CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W];
  reg [PZL_CPR_PHASE_W-1:0] kp_term_s13;
  reg [PZL_CPR_FREQ_W-1:0] ki_term_s13;
  reg [PZL_CPR_COUNT_W-1:0] count_plus_s13;
  reg [PZL_CPR_COUNT_W-1:0] count_limit_s13;
  reg advance_s13;
  reg fll_on_s13;

  always @(posedge clk) begin
    kp_term_s13     <= kp_shifted_s12[PZL_CPR_PHASE_W-1:0];
    ki_term_s13     <= ki_shifted_s12[PZL_CPR_FREQ_W-1:0];
    count_plus_s13  <= count_pipe[12] + 1'b1;
    count_limit_s13 <= {{(PZL_CPR_COUNT_W - 1) {1'b0}}, 1'b1} << interval_s12;
    advance_s13     <= acq_s12 ? lock_s12 : !lock_s12;
    fll_on_s13      <= fll_mant_s12 != {PZL_GAIN_MANT_W{1'b0}};
  end

  // s13: integrator, proportional path, acquisition state
  wire reached_s13 = count_plus_s13 == count_limit_s13;
  wire acq_s13 = acq_pipe[13];
  reg [PZL_CPR_FREQ_W-1:0] freq_next_s14;
  reg [PZL_CPR_PHASE_W-1:0] phase_partial_s14;
  reg acq_next_s14;
  reg [PZL_CPR_COUNT_W-1:0] count_next_s14;

  always @(posedge clk) begin
    freq_next_s14     <= freq_early_pipe[13] + ki_term_s13;
    phase_partial_s14 <= phase_pipe[13] + kp_term_s13;
    acq_next_s14      <= fll_on_s13 && (acq_s13 ^ (advance_s13 && reached_s13));
    count_next_s14    <= (fll_on_s13 && advance_s13 && !reached_s13) ? count_plus_s13 : {PZL_CPR_COUNT_W{1'b0}};
  end

  // s14: phase update, write back
  wire [PZL_CPR_PHASE_W-1:0] phase_next_s14 = phase_partial_s14 + freq_next_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_state  <= {(PZL_CPR_PHASE_W * NUM_CARRIERS) {1'b0}};
      freq_state   <= {(PZL_CPR_FREQ_W * NUM_CARRIERS) {1'b0}};
      metric_state <= {(PZL_CPR_METRIC_W * NUM_CARRIERS) {1'b0}};
      lock_state   <= {NUM_CARRIERS{1'b0}};
      acq_state    <= {NUM_CARRIERS{1'b0}};
      count_state  <= {(PZL_CPR_COUNT_W * NUM_CARRIERS) {1'b0}};
      prev_i_state <= {(PZL_CPR_ERR_W * NUM_CARRIERS) {1'b0}};
      prev_q_state <= {(PZL_CPR_ERR_W * NUM_CARRIERS) {1'b0}};
      fd_state     <= {(PZL_CPR_FD_W * NUM_CARRIERS) {1'b0}};
    end else if (write_s14) begin
      phase_state[slot_s14*PZL_CPR_PHASE_W+:PZL_CPR_PHASE_W]    <= phase_next_s14;
      freq_state[slot_s14*PZL_CPR_FREQ_W+:PZL_CPR_FREQ_W]       <= freq_next_s14;
      metric_state[slot_s14*PZL_CPR_METRIC_W+:PZL_CPR_METRIC_W] <= metric_s14;
      lock_state[slot_s14]                                       <= lock_s14;
      acq_state[slot_s14]                                        <= acq_next_s14;
      count_state[slot_s14*PZL_CPR_COUNT_W+:PZL_CPR_COUNT_W]    <= count_next_s14;
      prev_i_state[slot_s14*PZL_CPR_ERR_W+:PZL_CPR_ERR_W]       <= y_i_s14;
      prev_q_state[slot_s14*PZL_CPR_ERR_W+:PZL_CPR_ERR_W]       <= y_q_s14;
      fd_state[slot_s14*PZL_CPR_FD_W+:PZL_CPR_FD_W]             <= fd_s14;
    end
  end

endmodule
