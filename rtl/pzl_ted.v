module pzl_ted (
    clk,
    rst_n,
    itp_pre_valid,
    itp_pre_slot,
    itp_valid,
    itp_slot,
    itp_first,
    itp_apply,
    itp_ontime,
    itp_scnt,
    itp_i,
    itp_q,
    ctx_shadow_cfg,
    ctx_shadow_tloop,
    ctx_shadow_tpull,
    ctx_shadow_step,
    ctx_direct_apply,
    ctx_tlock,
    ctx_rho_min,
    ted_corr_valid,
    ted_corr_slot,
    ted_corr_value,
    ted_corr_target,
    ted_pre_valid,
    ted_pre_slot,
    ted_valid,
    ted_slot,
    ted_first,
    ted_apply,
    ted_i,
    ted_q,
    ted_tlock,
    ted_applied_valid,
    ted_applied_slot,
    ted_lock
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam SAMPLE_W = 2 * PZL_DATA_W;
  localparam MODE_W = 2;
  localparam GAINS_W = PZL_TED_GAINS_W;
  localparam LOOP_CONFIG_W = GAINS_W + PZL_TPULL_W + PZL_TED_RATIO_W;
  localparam NORM_W = 1 + SLOT_W + MODE_W + SAMPLE_W + PZL_SCNT_W + LOOP_CONFIG_W;

  input wire clk;
  input wire rst_n;

  input wire itp_pre_valid;
  input wire [SLOT_W-1:0] itp_pre_slot;
  input wire itp_valid;
  input wire [SLOT_W-1:0] itp_slot;
  input wire itp_first;
  input wire itp_apply;
  input wire itp_ontime;
  input wire [PZL_SCNT_W-1:0] itp_scnt;
  input wire signed [PZL_DATA_W-1:0] itp_i;
  input wire signed [PZL_DATA_W-1:0] itp_q;

  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  input wire [REG_W-1:0] ctx_rho_min;
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_tloop;
  input wire [REG_W-1:0] ctx_tlock;
  input wire [PZL_TPULL_W*NUM_CARRIERS-1:0] ctx_shadow_tpull;
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_step;
  input wire [NUM_CARRIERS-1:0] ctx_direct_apply;

  output wire ted_corr_valid;
  output wire [SLOT_W-1:0] ted_corr_slot;
  output wire [PZL_STEP_W-1:0] ted_corr_value;
  output wire [PZL_SCNT_W-1:0] ted_corr_target;

  output wire ted_pre_valid;
  output wire [SLOT_W-1:0] ted_pre_slot;
  output wire ted_valid;
  output wire [SLOT_W-1:0] ted_slot;
  output wire ted_first;
  output wire ted_apply;
  output wire signed [PZL_DATA_W-1:0] ted_i;
  output wire signed [PZL_DATA_W-1:0] ted_q;
  output wire ted_tlock;

  output wire ted_applied_valid;
  output wire [SLOT_W-1:0] ted_applied_slot;
  output wire [NUM_CARRIERS-1:0] ted_lock;

  genvar stage;

  // input and entry registers, active MU, mid interpolant store
  wire first_valid_s0;
  wire [SLOT_W-1:0] first_slot_s0;
  wire valid_s1;
  wire start_s1;
  wire apply_s1;
  wire [SLOT_W-1:0] slot_s1;
  wire [MODE_W-1:0] mode_s1;
  wire [PZL_SCNT_W-1:0] target_s1;
  wire signed [PZL_DATA_W-1:0] i_s1;
  wire signed [PZL_DATA_W-1:0] q_s1;
  wire signed [PZL_DATA_W-1:0] mid_i_s1;
  wire signed [PZL_DATA_W-1:0] mid_q_s1;
  wire [PZL_TED_THR_W-1:0] lock_on_s1;
  wire [PZL_TED_THR_W-1:0] lock_off_s1;
  wire [PZL_TED_AVG_W-1:0] lock_avg_s1;
  wire hop_enable_s1;
  wire [GAINS_W-1:0] gains_s1;
  wire [PZL_TPULL_W-1:0] tpull_s1;
  wire [PZL_TED_RATIO_W-1:0] ratio_s1;
  wire cordic_valid_s1;
  wire signed [PZL_DATA_W-1:0] cordic_i_s1;
  wire signed [PZL_DATA_W-1:0] cordic_q_s1;
  wire recip_valid_s1;
  wire signed [PZL_DATA_W-1:0] recip_i_s1;
  wire signed [PZL_DATA_W-1:0] recip_q_s1;
  wire [PZL_TED_RHO_W-1:0] recip_rho_s1;
  wire direct_valid_s1;

  pzl_ted_entry #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .itp_pre_valid    (itp_pre_valid),
      .itp_pre_slot     (itp_pre_slot),
      .itp_valid        (itp_valid),
      .itp_slot         (itp_slot),
      .itp_first        (itp_first),
      .itp_apply        (itp_apply),
      .itp_ontime       (itp_ontime),
      .itp_scnt         (itp_scnt),
      .itp_i            (itp_i),
      .itp_q            (itp_q),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_tloop (ctx_shadow_tloop),
      .ctx_shadow_tpull (ctx_shadow_tpull),
      .ctx_shadow_step  (ctx_shadow_step),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_tlock        (ctx_tlock),
      .ctx_rho_min      (ctx_rho_min),
      .ted_applied_valid(ted_applied_valid),
      .ted_applied_slot (ted_applied_slot),
      .first_valid_s0   (first_valid_s0),
      .first_slot_s0    (first_slot_s0),
      .valid_s1         (valid_s1),
      .start_s1         (start_s1),
      .apply_s1         (apply_s1),
      .slot_s1          (slot_s1),
      .mode_s1          (mode_s1),
      .target_s1        (target_s1),
      .i_s1             (i_s1),
      .q_s1             (q_s1),
      .mid_i_s1         (mid_i_s1),
      .mid_q_s1         (mid_q_s1),
      .lock_on_s1       (lock_on_s1),
      .lock_off_s1      (lock_off_s1),
      .lock_avg_s1      (lock_avg_s1),
      .hop_enable_s1    (hop_enable_s1),
      .gains_s1         (gains_s1),
      .tpull_s1         (tpull_s1),
      .ratio_s1         (ratio_s1),
      .cordic_valid_s1  (cordic_valid_s1),
      .cordic_i_s1      (cordic_i_s1),
      .cordic_q_s1      (cordic_q_s1),
      .recip_valid_s1   (recip_valid_s1),
      .recip_i_s1       (recip_i_s1),
      .recip_q_s1       (recip_q_s1),
      .recip_rho_s1     (recip_rho_s1),
      .direct_valid_s1  (direct_valid_s1)
  );

  // lock detector and symbol token
  wire hop_s10;

  pzl_ted_lock #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(ctx_direct_apply),
      .valid_s1        (valid_s1),
      .slot_s1         (slot_s1),
      .start_s1        (start_s1),
      .apply_s1        (apply_s1),
      .i_s1            (i_s1),
      .q_s1            (q_s1),
      .mid_i_s1        (mid_i_s1),
      .mid_q_s1        (mid_q_s1),
      .lock_on_s1      (lock_on_s1),
      .lock_off_s1     (lock_off_s1),
      .lock_avg_s1     (lock_avg_s1),
      .hop_enable_s1   (hop_enable_s1),
      .ted_pre_valid   (ted_pre_valid),
      .ted_pre_slot    (ted_pre_slot),
      .ted_valid       (ted_valid),
      .ted_slot        (ted_slot),
      .ted_first       (ted_first),
      .ted_apply       (ted_apply),
      .ted_i           (ted_i),
      .ted_q           (ted_q),
      .ted_tlock       (ted_tlock),
      .ted_lock        (ted_lock),
      .hop_s10         (hop_s10)
  );

  // hop flag from the lock stage to the loop filter
  reg [PZL_TED_HOP_DELAY-1:0] hop_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_pipe <= {PZL_TED_HOP_DELAY{1'b0}};
    end else begin
      hop_pipe <= {hop_pipe[PZL_TED_HOP_DELAY-2:0], hop_s10};
    end
  end

  wire hop_s24 = hop_pipe[PZL_TED_HOP_DELAY-1];

  // mu = 0
  wire cordic_valid_s20;
  wire signed [PZL_DATA_W-1:0] cordic_i_s20;
  wire signed [PZL_DATA_W-1:0] cordic_q_s20;

  pzl_cordic #(
      .DATA_W    (PZL_DATA_W),
      .ITERATIONS(PZL_TED_CORDIC_ITER),
      .VEC_FRAC  (PZL_TED_CORDIC_VFRAC),
      .ROT_W     (PZL_TED_CORDIC_ROT_W),
      .ROT_FRAC  (PZL_TED_CORDIC_RFRAC),
      .ROT_START (PZL_TED_CORDIC_START)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_valid_s1),
      .in_i     (cordic_i_s1),
      .in_q     (cordic_q_s1),
      .out_valid(cordic_valid_s20),
      .out_i    (cordic_i_s20),
      .out_q    (cordic_q_s20)
  );

  // mu = -1
  wire recip_valid_s20;
  wire signed [PZL_DATA_W-1:0] recip_i_s20;
  wire signed [PZL_DATA_W-1:0] recip_q_s20;

  pzl_ted_norm_recip u_norm_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_valid_s1),
      .in_i     (recip_i_s1),
      .in_q     (recip_q_s1),
      .in_rho   (recip_rho_s1),
      .out_valid(recip_valid_s20),
      .out_i    (recip_i_s20),
      .out_q    (recip_q_s20)
  );

  // mu = 1
  reg [PZL_TED_NORM_LAT-1:1] direct_valid;
  wire [PZL_TED_NORM_LAT-1:0] direct_load = {direct_valid, direct_valid_s1};
  wire [SAMPLE_W*(PZL_TED_NORM_LAT+1)-1:0] direct_pipe;

  assign direct_pipe[0+:SAMPLE_W] = {i_s1, q_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_valid <= {(PZL_TED_NORM_LAT - 1) {1'b0}};
    end else begin
      direct_valid <= direct_load[PZL_TED_NORM_LAT-2:0];
    end
  end

  generate
    for (stage = 0; stage < PZL_TED_NORM_LAT; stage = stage + 1) begin : g_direct
      wire               stage_clk;
      reg [SAMPLE_W-1:0] sample_q;

      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (direct_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk)
      );

      always @(posedge stage_clk) begin
        sample_q <= direct_pipe[stage*SAMPLE_W+:SAMPLE_W];
      end

      assign direct_pipe[(stage+1)*SAMPLE_W+:SAMPLE_W] = sample_q;
    end
  endgenerate

  wire [SAMPLE_W-1:0] direct_s20 = direct_pipe[PZL_TED_NORM_LAT*SAMPLE_W+:SAMPLE_W];

  // side data through the normalizer slot
  reg [PZL_TED_NORM_STAGES-1:0] norm_valid;
  wire [NORM_W-1:0] norm_data[0:PZL_TED_NORM_STAGES-1];

  wire [NORM_W-1:0] norm_data_s1 = {
    start_s1, slot_s1, mode_s1, mid_i_s1, mid_q_s1, target_s1, gains_s1, tpull_s1, ratio_s1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= {PZL_TED_NORM_STAGES{1'b0}};
    end else begin
      norm_valid <= {norm_valid[PZL_TED_NORM_STAGES-2:0], valid_s1};
    end
  end

  wire [PZL_TED_NORM_STAGES-1:0] norm_load = {norm_valid[PZL_TED_NORM_STAGES-2:0], valid_s1};

  // one gate per stage, opened by the token that enters it
  generate
    for (stage = 0; stage < PZL_TED_NORM_STAGES; stage = stage + 1) begin : g_norm
      wire              stage_clk;
      wire [NORM_W-1:0] data_in;
      reg  [NORM_W-1:0] data_q;

      if (stage == 0) begin : g_entry
        assign data_in = norm_data_s1;
      end else begin : g_chain
        assign data_in = norm_data[stage-1];
      end

      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (norm_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk)
      );

      always @(posedge stage_clk) begin
        data_q <= data_in;
      end

      assign norm_data[stage] = data_q;
    end
  endgenerate

  wire valid_s20 = norm_valid[PZL_TED_NORM_STAGES-2];
  wire [SLOT_W-1:0] slot_s20 = norm_data[PZL_TED_NORM_STAGES-2][NORM_W-2-:SLOT_W];

  // normalizer output select
  reg [SAMPLE_W-1:0] norm_s21;

  wire clk_s21;

  pzl_clock_gate u_gate_s21 (
      .clk        (clk),
      .enable     (valid_s20),
      .test_enable(1'b0),
      .gated_clk  (clk_s21)
  );

  always @(posedge clk_s21) begin
    if (cordic_valid_s20) begin
      norm_s21 <= {cordic_i_s20, cordic_q_s20};
    end else if (recip_valid_s20) begin
      norm_s21 <= {recip_i_s20, recip_q_s20};
    end else begin
      norm_s21 <= direct_s20;
    end
  end

  wire valid_s21 = norm_valid[PZL_TED_NORM_STAGES-1];
  wire start_s21;
  wire [SLOT_W-1:0] slot_s21;
  wire [MODE_W-1:0] mode_s21;
  wire signed [PZL_DATA_W-1:0] mid_i_s21;
  wire signed [PZL_DATA_W-1:0] mid_q_s21;
  wire [PZL_SCNT_W-1:0] target_s21;
  wire [LOOP_CONFIG_W-1:0] loop_config_s21;

  assign {start_s21, slot_s21, mode_s21, mid_i_s21, mid_q_s21, target_s21, loop_config_s21} = norm_data[PZL_TED_NORM_STAGES-1];

  // loop configuration on to the gain read stage
  localparam LOOP_CONFIG_STAGES = 3;

  reg [LOOP_CONFIG_STAGES-1:1] loop_config_valid;
  wire [LOOP_CONFIG_STAGES-1:0] loop_config_load = {loop_config_valid, valid_s21};
  wire [LOOP_CONFIG_W-1:0] loop_config_pipe[0:LOOP_CONFIG_STAGES];

  assign loop_config_pipe[0] = loop_config_s21;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_config_valid <= {(LOOP_CONFIG_STAGES - 1) {1'b0}};
    end else begin
      loop_config_valid <= loop_config_load[LOOP_CONFIG_STAGES-2:0];
    end
  end

  generate
    for (stage = 0; stage < LOOP_CONFIG_STAGES; stage = stage + 1) begin : g_loop_config
      wire                     stage_clk;
      reg  [LOOP_CONFIG_W-1:0] config_q;

      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (loop_config_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk)
      );

      always @(posedge stage_clk) begin
        config_q <= loop_config_pipe[stage];
      end

      assign loop_config_pipe[stage+1] = config_q;
    end
  endgenerate

  wire [LOOP_CONFIG_W-1:0] loop_config_s24 = loop_config_pipe[LOOP_CONFIG_STAGES];
  wire [GAINS_W-1:0] gains_s24 = loop_config_s24[PZL_TED_RATIO_W+PZL_TPULL_W+:GAINS_W];
  wire [PZL_TPULL_W-1:0] tpull_s24 = loop_config_s24[PZL_TED_RATIO_W+:PZL_TPULL_W];
  wire [PZL_TED_RATIO_W-1:0] ratio_s24 = loop_config_s24[PZL_TED_RATIO_W-1:0];

  // detector
  wire valid_s24;
  wire valid_s25;
  wire start_s25;
  wire [SLOT_W-1:0] slot_s25;
  wire signed [PZL_TED_U_W-1:0] u_s25;
  wire [PZL_SCNT_W-1:0] target_s25;

  pzl_ted_detect #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_detect (
      .clk           (clk),
      .rst_n         (rst_n),
      .first_valid_s0(first_valid_s0),
      .first_slot_s0 (first_slot_s0),
      .valid_s20     (valid_s20),
      .slot_s20      (slot_s20),
      .valid_s21     (valid_s21),
      .start_s21     (start_s21),
      .slot_s21      (slot_s21),
      .mode_s21      (mode_s21),
      .norm_i_s21    (norm_s21[SAMPLE_W-1:PZL_DATA_W]),
      .norm_q_s21    (norm_s21[PZL_DATA_W-1:0]),
      .mid_i_s21     (mid_i_s21),
      .mid_q_s21     (mid_q_s21),
      .target_s21    (target_s21),
      .valid_s24     (valid_s24),
      .valid_s25     (valid_s25),
      .start_s25     (start_s25),
      .slot_s25      (slot_s25),
      .u_s25         (u_s25),
      .target_s25    (target_s25)
  );

  // loop filter and correction
  pzl_ted_loop #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_s24       (valid_s24),
      .gains_s24       (gains_s24),
      .tpull_s24       (tpull_s24),
      .ratio_s24       (ratio_s24),
      .hop_s24         (hop_s24),
      .valid_s25       (valid_s25),
      .start_s25       (start_s25),
      .slot_s25        (slot_s25),
      .u_s25           (u_s25),
      .target_s25      (target_s25),
      .ted_corr_valid  (ted_corr_valid),
      .ted_corr_slot   (ted_corr_slot),
      .ted_corr_value  (ted_corr_value),
      .ted_corr_target (ted_corr_target)
  );

endmodule
