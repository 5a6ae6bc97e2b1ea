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
  `include "pzl_unit_defaults.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam SAMPLE_W = 2 * PZL_DATA_W;
  localparam TLOOP_W = PZL_TED_GAINS_W;
  localparam CORR_STEPS = (PZL_TED_CORR_SPAN + NUM_CARRIERS - 1) / NUM_CARRIERS;
  localparam [PZL_SCNT_W-1:0] CORR_OFFSET = CORR_STEPS[PZL_SCNT_W-1:0];
  localparam [TLOOP_W-1:0] TLOOP_RESET = {
    PZL_TLOOP_RESET[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_TLOOP_RESET[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    PZL_TLOOP_RESET[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_TLOOP_RESET[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  localparam GAIN_KP_MANT_LSB = 0;
  localparam GAIN_KP_SHIFT_LSB = GAIN_KP_MANT_LSB + PZL_GAIN_MANT_W;
  localparam GAIN_KI_MANT_LSB = GAIN_KP_SHIFT_LSB + PZL_GAIN_SHIFT_W;
  localparam GAIN_KI_SHIFT_LSB = GAIN_KI_MANT_LSB + PZL_GAIN_MANT_W;
  localparam [PZL_TPULL_W-1:0] TPULL_RESET = PZL_TPULL_RESET[PZL_TPULL_W-1:0];
  localparam MODE_W = 2;
  localparam NORM_W = 1 + SLOT_W + MODE_W + SAMPLE_W + TLOOP_W + PZL_TPULL_W + PZL_SCNT_W;
  localparam [MODE_W-1:0] MODE_RESET = PZL_CFG_RESET[PZL_CFG_MU_LSB+:MODE_W];
  localparam [NUM_CARRIERS-1:0] ONE_HOT_BASE = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1};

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

  // only the MU field of CFG and the low half of RHO_MIN are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  input wire [REG_W-1:0] ctx_rho_min;
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_tloop;
  input wire [REG_W-1:0] ctx_tlock;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PZL_TPULL_W*NUM_CARRIERS-1:0] ctx_shadow_tpull;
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

  integer carrier;
  genvar stage;

  // input register
  reg valid_s0;
  reg ontime_s0;
  reg first_s0;
  reg apply_s0;
  reg [SLOT_W-1:0] slot_s0;
  reg [PZL_SCNT_W-1:0] scnt_s0;
  reg signed [PZL_DATA_W-1:0] i_s0;
  reg signed [PZL_DATA_W-1:0] q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0  <= 1'b0;
      ontime_s0 <= 1'b0;
      first_s0  <= 1'b0;
      apply_s0  <= 1'b0;
      slot_s0   <= {SLOT_W{1'b0}};
    end else begin
      valid_s0  <= itp_valid;
      ontime_s0 <= itp_ontime;
      first_s0  <= itp_first;
      apply_s0  <= itp_apply;
      slot_s0   <= itp_slot;
    end
  end

  wire clk_s0;

  pzl_clock_gate u_gate_s0 (
      .clk        (clk),
      .enable     (itp_valid),
      .test_enable(1'b0),
      .gated_clk  (clk_s0)
  );

  always @(posedge clk_s0) begin
    scnt_s0 <= itp_scnt;
    i_s0    <= itp_i;
    q_s0    <= itp_q;
  end

  // active configuration
  reg [TLOOP_W-1:0] active_tloop[0:NUM_CARRIERS-1];
  reg [PZL_TPULL_W-1:0] active_tpull[0:NUM_CARRIERS-1];
  reg [MODE_W-1:0] active_mode[0:NUM_CARRIERS-1];
  reg [NUM_CARRIERS-1:0] restart;

  wire symbol_s0 = valid_s0 & ontime_s0;
  wire load_s0 = symbol_s0 & apply_s0;
  wire [NUM_CARRIERS-1:0] slot_select_s0 = ONE_HOT_BASE << slot_s0;
  wire [NUM_CARRIERS-1:0] load_select_s0 = load_s0 ? slot_select_s0 : {NUM_CARRIERS{1'b0}};
  wire [NUM_CARRIERS-1:0] token_select_s0 = valid_s0 ? slot_select_s0 : {NUM_CARRIERS{1'b0}};
  wire restart_set_s0 = valid_s0 & first_s0 & ~ontime_s0;

  // reserved bits of the register are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] shadow_reg_s0 = ctx_shadow_tloop[slot_s0*REG_W+:REG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TLOOP_W-1:0] shadow_tloop_s0 = {
    shadow_reg_s0[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    shadow_reg_s0[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    shadow_reg_s0[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    shadow_reg_s0[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  wire [PZL_TPULL_W-1:0] shadow_tpull_s0 = ctx_shadow_tpull[slot_s0*PZL_TPULL_W+:PZL_TPULL_W];
  wire [TLOOP_W-1:0] tloop_s0 = apply_s0 ? shadow_tloop_s0 : active_tloop[slot_s0];
  wire [PZL_TPULL_W-1:0] tpull_s0 = apply_s0 ? shadow_tpull_s0 : active_tpull[slot_s0];
  wire start_s0 = first_s0 | restart[slot_s0];

  // value 3 of the MU field behaves as mu = 1
  wire [MODE_W-1:0] shadow_mode_s0 = ctx_shadow_cfg[slot_s0*REG_W+PZL_CFG_MU_LSB+:MODE_W];
  wire [MODE_W-1:0] mode_field_s0 = apply_s0 ? shadow_mode_s0 : active_mode[slot_s0];
  wire mode_zero_s0 = mode_field_s0 == PZL_MU_ZERO;
  wire mode_minus1_s0 = mode_field_s0 == PZL_MU_MINUS1;
  wire [MODE_W-1:0] mode_s0 = (mode_zero_s0 | mode_minus1_s0) ? mode_field_s0 : PZL_MU_PLUS1;

  assign ted_applied_valid = load_s0;
  assign ted_applied_slot  = slot_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart <= {NUM_CARRIERS{1'b0}};
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        active_tloop[carrier] <= TLOOP_RESET;
        active_tpull[carrier] <= TPULL_RESET;
        active_mode[carrier]  <= MODE_RESET;
      end
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        if (ctx_direct_apply[carrier] || load_select_s0[carrier]) begin
          active_tloop[carrier] <= {
            ctx_shadow_tloop[carrier*REG_W+PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
            ctx_shadow_tloop[carrier*REG_W+PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
            ctx_shadow_tloop[carrier*REG_W+PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
            ctx_shadow_tloop[carrier*REG_W+PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
          };
          active_tpull[carrier] <= ctx_shadow_tpull[carrier*PZL_TPULL_W+:PZL_TPULL_W];
          active_mode[carrier]  <= ctx_shadow_cfg[carrier*REG_W+PZL_CFG_MU_LSB+:MODE_W];
        end
      end

      // a first flag on a mid interpolant moves to the next on-time one
      restart <= (restart & ~ctx_direct_apply & ~token_select_s0) | (restart_set_s0 ? slot_select_s0 : {NUM_CARRIERS{1'b0}});
    end
  end

  // mid interpolant store
  wire [SAMPLE_W-1:0] mid_read_s1;

  pzl_ram_1r1w #(
      .WIDTH(SAMPLE_W),
      .DEPTH(NUM_CARRIERS)
  ) u_mid_ram (
      .clk    (clk),
      .rd_en  (symbol_s0),
      .rd_addr(slot_s0),
      .rd_data(mid_read_s1),
      .wr_en  (valid_s0 & ~ontime_s0),
      .wr_addr(slot_s0),
      .wr_data({i_s0, q_s0})
  );

  // entry register
  reg valid_s1;
  reg start_s1;
  reg mid_clear_s1;
  reg apply_s1;
  reg [SLOT_W-1:0] slot_s1;
  reg [MODE_W-1:0] mode_s1;
  reg [PZL_SCNT_W-1:0] target_s1;
  reg signed [PZL_DATA_W-1:0] i_s1;
  reg signed [PZL_DATA_W-1:0] q_s1;
  reg [TLOOP_W-1:0] tloop_s1;
  reg [PZL_TPULL_W-1:0] tpull_s1;
  reg [PZL_TED_THR_W-1:0] lock_on_s1;
  reg [PZL_TED_THR_W-1:0] lock_off_s1;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      start_s1 <= 1'b0;
      apply_s1 <= 1'b0;
      slot_s1  <= {SLOT_W{1'b0}};
    end else begin
      valid_s1 <= symbol_s0;
      start_s1 <= start_s0;
      apply_s1 <= apply_s0;
      slot_s1  <= slot_s0;
    end
  end

  wire clk_s1;

  pzl_clock_gate u_gate_s1 (
      .clk        (clk),
      .enable     (symbol_s0),
      .test_enable(1'b0),
      .gated_clk  (clk_s1)
  );

  always @(posedge clk_s1) begin
    mid_clear_s1 <= first_s0;
    mode_s1      <= mode_s0;
    target_s1    <= scnt_s0 + CORR_OFFSET;
    i_s1         <= i_s0;
    q_s1         <= q_s0;
    tloop_s1     <= tloop_s0;
    tpull_s1     <= tpull_s0;
    lock_on_s1   <= ctx_tlock[PZL_LOCK_ON_LSB+:PZL_TED_THR_W];
    lock_off_s1  <= ctx_tlock[PZL_LOCK_OFF_LSB+:PZL_TED_THR_W];
    lock_avg_s1  <= ctx_tlock[PZL_LOCK_AVG_LSB+:PZL_TED_AVG_W];
  end

  // the interpolant that carries itp_first has no mid interpolant before it
  wire signed [PZL_DATA_W-1:0] mid_i_s1 = mid_clear_s1 ? {PZL_DATA_W{1'b0}} : mid_read_s1[SAMPLE_W-1:PZL_DATA_W];
  wire signed [PZL_DATA_W-1:0] mid_q_s1 = mid_clear_s1 ? {PZL_DATA_W{1'b0}} : mid_read_s1[PZL_DATA_W-1:0];

  // lock detector and symbol token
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
      .ted_pre_valid   (ted_pre_valid),
      .ted_pre_slot    (ted_pre_slot),
      .ted_valid       (ted_valid),
      .ted_slot        (ted_slot),
      .ted_first       (ted_first),
      .ted_apply       (ted_apply),
      .ted_i           (ted_i),
      .ted_q           (ted_q),
      .ted_tlock       (ted_tlock),
      .ted_lock        (ted_lock)
  );

  // normalizer inputs, held for tokens of the other modes
  reg cordic_valid_s1;
  reg recip_valid_s1;
  reg direct_valid_s1;
  reg signed [PZL_DATA_W-1:0] cordic_i_s1;
  reg signed [PZL_DATA_W-1:0] cordic_q_s1;
  reg signed [PZL_DATA_W-1:0] recip_i_s1;
  reg signed [PZL_DATA_W-1:0] recip_q_s1;
  reg [PZL_TED_RHO_W-1:0] recip_rho_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_s1 <= 1'b0;
      recip_valid_s1  <= 1'b0;
      direct_valid_s1 <= 1'b0;
    end else begin
      cordic_valid_s1 <= symbol_s0 & mode_zero_s0;
      recip_valid_s1  <= symbol_s0 & mode_minus1_s0;
      direct_valid_s1 <= symbol_s0 & ~mode_zero_s0 & ~mode_minus1_s0;
    end
  end

  wire cordic_clk_s1;

  pzl_clock_gate u_cordic_gate_s1 (
      .clk        (clk),
      .enable     (symbol_s0 && mode_zero_s0),
      .test_enable(1'b0),
      .gated_clk  (cordic_clk_s1)
  );

  always @(posedge cordic_clk_s1) begin
    cordic_i_s1 <= i_s0;
    cordic_q_s1 <= q_s0;
  end

  wire recip_clk_s1;

  pzl_clock_gate u_recip_gate_s1 (
      .clk        (clk),
      .enable     (symbol_s0 && mode_minus1_s0),
      .test_enable(1'b0),
      .gated_clk  (recip_clk_s1)
  );

  always @(posedge recip_clk_s1) begin
    recip_i_s1   <= i_s0;
    recip_q_s1   <= q_s0;
    recip_rho_s1 <= ctx_rho_min[PZL_TED_RHO_W-1:0];
  end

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
    start_s1, slot_s1, mode_s1, mid_i_s1, mid_q_s1, tloop_s1, tpull_s1, target_s1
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
  wire [TLOOP_W-1:0] tloop_s21;
  wire [PZL_TPULL_W-1:0] tpull_s21;
  wire [PZL_SCNT_W-1:0] target_s21;

  assign {
    start_s21, slot_s21, mode_s21, mid_i_s21, mid_q_s21, tloop_s21, tpull_s21, target_s21
  } = norm_data[PZL_TED_NORM_STAGES-1];

  wire signed [PZL_DATA_W-1:0] norm_i_s21 = norm_s21[SAMPLE_W-1:PZL_DATA_W];
  wire signed [PZL_DATA_W-1:0] norm_q_s21 = norm_s21[PZL_DATA_W-1:0];

  // previous normalized interpolant, read and written at the normalizer output
  wire [SAMPLE_W-1:0] prev_read_s21;

  pzl_ram_1r1w #(
      .WIDTH(SAMPLE_W),
      .DEPTH(NUM_CARRIERS)
  ) u_prev_ram (
      .clk    (clk),
      .rd_en  (valid_s20),
      .rd_addr(slot_s20),
      .rd_data(prev_read_s21),
      .wr_en  (valid_s21),
      .wr_addr(slot_s21),
      .wr_data({norm_i_s21, norm_q_s21})
  );

  wire signed [PZL_DATA_W-1:0] prev_i_s21 = prev_read_s21[SAMPLE_W-1:PZL_DATA_W];
  wire signed [PZL_DATA_W-1:0] prev_q_s21 = prev_read_s21[PZL_DATA_W-1:0];
  wire signed [PZL_TED_DIFF_W-1:0] diff_i_s21 = prev_i_s21 - norm_i_s21;
  wire signed [PZL_TED_DIFF_W-1:0] diff_q_s21 = prev_q_s21 - norm_q_s21;

  // detector difference
  reg valid_s22;
  reg start_s22;
  reg [SLOT_W-1:0] slot_s22;
  reg [MODE_W-1:0] mode_s22;
  reg signed [PZL_TED_DIFF_W-1:0] diff_i_s22;
  reg signed [PZL_TED_DIFF_W-1:0] diff_q_s22;
  reg signed [PZL_DATA_W-1:0] mid_i_s22;
  reg signed [PZL_DATA_W-1:0] mid_q_s22;
  reg [TLOOP_W-1:0] tloop_s22;
  reg [PZL_TPULL_W-1:0] tpull_s22;
  reg [PZL_SCNT_W-1:0] target_s22;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s22 <= 1'b0;
    end else begin
      valid_s22 <= valid_s21;
    end
  end

  wire clk_s22;

  pzl_clock_gate u_gate_s22 (
      .clk        (clk),
      .enable     (valid_s21),
      .test_enable(1'b0),
      .gated_clk  (clk_s22)
  );

  always @(posedge clk_s22) begin
    start_s22  <= start_s21;
    slot_s22   <= slot_s21;
    mode_s22   <= mode_s21;
    diff_i_s22 <= start_s21 ? {PZL_TED_DIFF_W{1'b0}} : diff_i_s21;
    diff_q_s22 <= start_s21 ? {PZL_TED_DIFF_W{1'b0}} : diff_q_s21;
    mid_i_s22  <= mid_i_s21;
    mid_q_s22  <= mid_q_s21;
    tloop_s22  <= tloop_s21;
    tpull_s22  <= tpull_s21;
    target_s22 <= target_s21;
  end

  // detector products
  reg valid_s23;
  reg start_s23;
  reg [SLOT_W-1:0] slot_s23;
  reg [MODE_W-1:0] mode_s23;
  reg signed [PZL_TED_PROD_W-1:0] prod_i_s23;
  reg signed [PZL_TED_PROD_W-1:0] prod_q_s23;
  reg [TLOOP_W-1:0] tloop_s23;
  reg [PZL_TPULL_W-1:0] tpull_s23;
  reg [PZL_SCNT_W-1:0] target_s23;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s23 <= 1'b0;
    end else begin
      valid_s23 <= valid_s22;
    end
  end

  wire clk_s23;

  pzl_clock_gate u_gate_s23 (
      .clk        (clk),
      .enable     (valid_s22),
      .test_enable(1'b0),
      .gated_clk  (clk_s23)
  );

  always @(posedge clk_s23) begin
    start_s23  <= start_s22;
    slot_s23   <= slot_s22;
    mode_s23   <= mode_s22;
    prod_i_s23 <= diff_i_s22 * mid_i_s22;
    prod_q_s23 <= diff_q_s22 * mid_q_s22;
    tloop_s23  <= tloop_s22;
    tpull_s23  <= tpull_s22;
    target_s23 <= target_s22;
  end

  // product sum, low part with the rounding half of the mode first
  localparam [PZL_TED_U_LOW_W-1:0] U_HALF_MU1 = 1 << (PZL_TED_U_SHIFT_MU1 - 1);
  localparam [PZL_TED_U_LOW_W-1:0] U_HALF_MU0 = 1 << (PZL_TED_U_SHIFT_MU0 - 1);
  localparam [PZL_TED_U_LOW_W-1:0] U_HALF_MUM1 = 1 << (PZL_TED_U_SHIFT_MUM1 - 1);

  reg valid_s24;
  reg start_s24;
  reg [SLOT_W-1:0] slot_s24;
  reg [MODE_W-1:0] mode_s24;
  reg [PZL_TED_U_CARRY_W-1:0] carry_s24;
  reg [PZL_TED_U_FRAC_W-1:0] frac_s24;
  reg signed [PZL_TED_U_HIGH_W-1:0] high_i_s24;
  reg signed [PZL_TED_U_HIGH_W-1:0] high_q_s24;
  reg [TLOOP_W-1:0] tloop_s24;
  reg [PZL_TPULL_W-1:0] tpull_s24;
  reg [PZL_SCNT_W-1:0] target_s24;

  wire [PZL_TED_U_LOW_W-1:0] low_i_s23 = {{PZL_TED_U_CARRY_W{1'b0}}, prod_i_s23[PZL_TED_U_SPLIT-1:0]};
  wire [PZL_TED_U_LOW_W-1:0] low_q_s23 = {{PZL_TED_U_CARRY_W{1'b0}}, prod_q_s23[PZL_TED_U_SPLIT-1:0]};
  wire [PZL_TED_U_LOW_W-1:0] u_half_s23 = (mode_s23 == PZL_MU_ZERO) ? U_HALF_MU0
      : ((mode_s23 == PZL_MU_MINUS1) ? U_HALF_MUM1 : U_HALF_MU1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_TED_U_LOW_W-1:0] low_s23 = low_i_s23 + low_q_s23 + u_half_s23;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s24 <= 1'b0;
    end else begin
      valid_s24 <= valid_s23;
    end
  end

  wire clk_s24;

  pzl_clock_gate u_gate_s24 (
      .clk        (clk),
      .enable     (valid_s23),
      .test_enable(1'b0),
      .gated_clk  (clk_s24)
  );

  always @(posedge clk_s24) begin
    start_s24  <= start_s23;
    slot_s24   <= slot_s23;
    mode_s24   <= mode_s23;
    carry_s24  <= low_s23[PZL_TED_U_LOW_W-1:PZL_TED_U_SPLIT];
    frac_s24   <= low_s23[PZL_TED_U_SPLIT-1:PZL_TED_U_SHIFT_MU1];
    high_i_s24 <= prod_i_s23[PZL_TED_PROD_W-1:PZL_TED_U_SPLIT];
    high_q_s24 <= prod_q_s23[PZL_TED_PROD_W-1:PZL_TED_U_SPLIT];
    tloop_s24  <= tloop_s23;
    tpull_s24  <= tpull_s23;
    target_s24 <= target_s23;
  end

  // high part, shift of the mode and saturation
  localparam [PZL_TED_U_W-1:0] U_MAX = {1'b0, {(PZL_TED_U_W - 1) {1'b1}}};
  localparam [PZL_TED_U_W-1:0] U_MIN = {1'b1, {(PZL_TED_U_W - 1) {1'b0}}};
  localparam U_EXT_W = PZL_TED_U_SUM_W - PZL_TED_U_HIGH_W;
  localparam U_MU0_W = PZL_TED_U_SHIFT_MUM1 - PZL_TED_U_SHIFT_MU0;

  wire [PZL_TED_U_SUM_W-1:0] carry_wide_s24 = {{(PZL_TED_U_SUM_W - PZL_TED_U_CARRY_W) {1'b0}}, carry_s24};
  wire signed [PZL_TED_U_SUM_W-1:0] sum_s24 = {{U_EXT_W{high_i_s24[PZL_TED_U_HIGH_W-1]}}, high_i_s24}
      + {{U_EXT_W{high_q_s24[PZL_TED_U_HIGH_W-1]}}, high_q_s24} + $signed(carry_wide_s24);
  wire sum_sign_s24 = sum_s24[PZL_TED_U_SUM_W-1];
  wire [PZL_TED_U_WIDE_W-1:0] wide_mu1_s24 = {sum_s24, frac_s24};
  wire [PZL_TED_U_WIDE_W-1:0] wide_mu0_s24 = {
    {(PZL_TED_U_FRAC_W - U_MU0_W) {sum_sign_s24}}, sum_s24, frac_s24[PZL_TED_U_FRAC_W-1-:U_MU0_W]
  };
  wire [PZL_TED_U_WIDE_W-1:0] wide_mum1_s24 = {{PZL_TED_U_FRAC_W{sum_sign_s24}}, sum_s24};
  wire [PZL_TED_U_WIDE_W-1:0] wide_s24 = (mode_s24 == PZL_MU_ZERO) ? wide_mu0_s24
      : ((mode_s24 == PZL_MU_MINUS1) ? wide_mum1_s24 : wide_mu1_s24);
  wire wide_high_s24 = ~wide_s24[PZL_TED_U_WIDE_W-1] & (|wide_s24[PZL_TED_U_WIDE_W-2:PZL_TED_U_W-1]);
  wire wide_low_s24 = wide_s24[PZL_TED_U_WIDE_W-1] & ~(&wide_s24[PZL_TED_U_WIDE_W-2:PZL_TED_U_W-1]);

  reg valid_s25;
  reg start_s25;
  reg [SLOT_W-1:0] slot_s25;
  reg signed [PZL_TED_U_W-1:0] u_s25;
  reg [TLOOP_W-1:0] tloop_s25;
  reg [PZL_TPULL_W-1:0] tpull_s25;
  reg [PZL_SCNT_W-1:0] target_s25;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s25 <= 1'b0;
    end else begin
      valid_s25 <= valid_s24;
    end
  end

  wire clk_s25;

  pzl_clock_gate u_gate_s25 (
      .clk        (clk),
      .enable     (valid_s24),
      .test_enable(1'b0),
      .gated_clk  (clk_s25)
  );

  always @(posedge clk_s25) begin
    start_s25  <= start_s24;
    slot_s25   <= slot_s24;
    u_s25      <= wide_high_s24 ? U_MAX : (wide_low_s24 ? U_MIN : wide_s24[PZL_TED_U_W-1:0]);
    tloop_s25  <= tloop_s24;
    tpull_s25  <= tpull_s24;
    target_s25 <= target_s24;
  end

  // loop filter and correction
  pzl_ted_loop #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_s25      (valid_s25),
      .start_s25      (start_s25),
      .slot_s25       (slot_s25),
      .u_s25          (u_s25),
      .kp_mant_s25    (tloop_s25[GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]),
      .kp_shift_s25   (tloop_s25[GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W]),
      .ki_mant_s25    (tloop_s25[GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W]),
      .ki_shift_s25   (tloop_s25[GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W]),
      .tpull_s25      (tpull_s25),
      .target_s25     (target_s25),
      .ted_corr_valid (ted_corr_valid),
      .ted_corr_slot  (ted_corr_slot),
      .ted_corr_value (ted_corr_value),
      .ted_corr_target(ted_corr_target)
  );

endmodule
