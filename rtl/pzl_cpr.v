module pzl_cpr #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            ted_pre_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ted_pre_slot,
    input  wire                            ted_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ted_slot,
    input  wire                            ted_first,
    input  wire                            ted_apply,
    input  wire [                    15:0] ted_i,
    input  wire [                    15:0] ted_q,
    input  wire                            ted_tlock,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cloop,
    input  wire [     32*NUM_CARRIERS-1:0] ctx_shadow_cacq,
    input  wire [     48*NUM_CARRIERS-1:0] ctx_shadow_apsk,
    input  wire [        NUM_CARRIERS-1:0] ctx_direct_apply,
    // reserved bits of CLOCK are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    31:0] ctx_clock,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            cpr_pre_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] cpr_pre_slot,
    output wire                            cpr_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] cpr_slot,
    output wire                            cpr_first,
    output wire                            cpr_apply,
    output wire [                    15:0] cpr_i,
    output wire [                    15:0] cpr_q,
    output wire                            cpr_tlock,
    output wire                            cpr_clock,
    output wire                            cpr_applied_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] cpr_applied_slot,
    output wire [        NUM_CARRIERS-1:0] cpr_lock,
    output wire [        NUM_CARRIERS-1:0] cpr_acquiring,
    output wire [     32*NUM_CARRIERS-1:0] cpr_freq
);

  `include "pzl_defs.vh"
  `include "pzl_unit_defaults.vh"
  `include "pzl_cpr_defs.vh"
  `include "pzl_ctx_defs.vh"
  `include "pzl_demap_defs.vh"
  `include "pzl_sine_table.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam TOKEN_W = SLOT_W + 3;
  localparam MOD_W = 2;

  localparam [PZL_CPR_GAIN_W-1:0] GAIN_RESET = {
    PZL_CLOOP_RESET[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CLOOP_RESET[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  localparam [PZL_CPR_CACQ_W-1:0] CACQ_RESET = {
    PZL_CACQ_RESET[PZL_CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W],
    PZL_CACQ_RESET[PZL_CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W],
    PZL_CACQ_RESET[PZL_CACQ_FLL_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    PZL_CACQ_RESET[PZL_CACQ_FLL_MANT_LSB+:PZL_GAIN_MANT_W]
  };
  localparam [MOD_W-1:0] MOD_RESET = PZL_CFG_RESET[PZL_CFG_MOD_LSB+:MOD_W];
  localparam [PZL_CPR_RING_SUM_W-1:0] RING_SUM_RESET =
      PZL_CTX_APSK_RESET[PZL_DMP_R1_LSB+:PZL_DMP_CONST_W]
      + PZL_CTX_APSK_RESET[PZL_DMP_R2_LSB+:PZL_DMP_CONST_W];

  // reserved bits of CACQ and CLOOP are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function [PZL_CPR_CACQ_W-1:0] cacq_fields;
    input [REG_W-1:0] value;
    begin
      cacq_fields = {
        value[PZL_CACQ_LOSS_LSB+:PZL_CPR_INTERVAL_W],
        value[PZL_CACQ_DWELL_LSB+:PZL_CPR_INTERVAL_W],
        value[PZL_CACQ_FLL_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        value[PZL_CACQ_FLL_MANT_LSB+:PZL_GAIN_MANT_W]
      };
    end
  endfunction

  function [PZL_CPR_GAIN_W-1:0] gain_fields;
    input [REG_W-1:0] value;
    begin
      gain_fields = {
        value[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        value[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
        value[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        value[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // input token
  wire                      valid_s0 = ted_valid;
  wire [        SLOT_W-1:0] slot_s0 = ted_slot;
  wire                      first_s0 = ted_first;
  wire                      apply_s0 = ted_apply;
  wire                      tlock_s0 = ted_tlock;
  wire [    PZL_DATA_W-1:0] x_i_s0 = ted_i;
  wire [    PZL_DATA_W-1:0] x_q_s0 = ted_q;
  wire [PZL_LOCK_CFG_W-1:0] clock_cfg_s0 = ctx_clock[PZL_LOCK_CFG_W-1:0];

  // active fields, packed mod, gains and acquisition
  localparam ACTIVE_W = MOD_W + PZL_CPR_GAIN_W + PZL_CPR_CACQ_W + PZL_CPR_RING_SUM_W;
  localparam [ACTIVE_W-1:0] ACTIVE_RESET = {RING_SUM_RESET, CACQ_RESET, GAIN_RESET, MOD_RESET};

  wire                    load_s0;
  wire                    load_valid_s0;
  wire [      SLOT_W-1:0] load_slot_s0;
  // owed is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CARRIERS-1:0] owed;
  /* verilator lint_on UNUSEDSIGNAL */

  pzl_cfg_load #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_cfg_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(ctx_direct_apply),
      .pre_valid       (ted_pre_valid),
      .pre_slot        (ted_pre_slot),
      .token_valid     (valid_s0),
      .token_slot      (slot_s0),
      .token_apply     (apply_s0),
      .token_load      (load_s0),
      .load_valid      (load_valid_s0),
      .load_slot       (load_slot_s0),
      .owed            (owed)
  );

  // shadow fields of the loaded carrier, reserved bits dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] shadow_cfg_s0 = ctx_shadow_cfg[load_slot_s0*REG_W+:REG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  // k_a of the APSK word is the demapper's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_DMP_APSK_W-1:0] shadow_apsk_s0 = ctx_shadow_apsk[load_slot_s0*PZL_DMP_APSK_W+:PZL_DMP_APSK_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PZL_CPR_RING_SUM_W-1:0] shadow_ring_sum_s0 = shadow_apsk_s0[PZL_DMP_R1_LSB+:PZL_DMP_CONST_W]
                                                    + shadow_apsk_s0[PZL_DMP_R2_LSB+:PZL_DMP_CONST_W];
  wire [ACTIVE_W-1:0] shadow_active_s0 = {
    shadow_ring_sum_s0,
    cacq_fields(ctx_shadow_cacq[load_slot_s0*REG_W+:REG_W]),
    gain_fields(ctx_shadow_cloop[load_slot_s0*REG_W+:REG_W]),
    shadow_cfg_s0[PZL_CFG_MOD_LSB+:MOD_W]
  };

  // active array, read one cycle ahead of s0 and written in s0
  wire [ACTIVE_W-1:0] stored_active_s0;

  pzl_ram_1r1w #(
      .WIDTH(ACTIVE_W),
      .DEPTH(NUM_CARRIERS)
  ) u_active (
      .clk    (clk),
      .rd_en  (ted_pre_valid),
      .rd_addr(ted_pre_slot),
      .rd_data(stored_active_s0),
      .wr_en  (load_valid_s0),
      .wr_addr(load_slot_s0),
      .wr_data(shadow_active_s0)
  );

  // a row that was never loaded reads as the reset values
  reg [NUM_CARRIERS-1:0] active_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_written <= {NUM_CARRIERS{1'b0}};
    end else if (load_valid_s0) begin
      active_written[load_slot_s0] <= 1'b1;
    end
  end

  wire [ACTIVE_W-1:0] active_s0 = load_s0 ? shadow_active_s0
                                          : (active_written[slot_s0] ? stored_active_s0 : ACTIVE_RESET);
  wire [MOD_W-1:0] mod_s0 = active_s0[0+:MOD_W];
  wire [PZL_CPR_GAIN_W-1:0] gain_s0 = active_s0[MOD_W+:PZL_CPR_GAIN_W];
  wire [PZL_CPR_CACQ_W-1:0] cacq_s0 = active_s0[MOD_W+PZL_CPR_GAIN_W+:PZL_CPR_CACQ_W];
  wire [PZL_CPR_RING_SUM_W-1:0] ring_sum_s0 = active_s0[ACTIVE_W-1-:PZL_CPR_RING_SUM_W];
  wire marked_s0 = valid_s0 && apply_s0;

  // apply report one cycle after a marked load
  reg applied_valid_s1;
  reg [SLOT_W-1:0] applied_slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_valid_s1 <= 1'b0;
    end else begin
      applied_valid_s1 <= marked_s0;
    end
  end

  always @(posedge clk) begin
    if (marked_s0) begin
      applied_slot_s1 <= slot_s0;
    end
  end

  assign cpr_applied_valid = applied_valid_s1;
  assign cpr_applied_slot  = applied_slot_s1;

  // token and configuration of s1
  reg                          valid_s1;
  reg [           TOKEN_W-1:0] token_s1;
  reg [             MOD_W-1:0] mod_s1;
  reg [    PZL_CPR_GAIN_W-1:0] gain_s1;
  reg [    PZL_CPR_CACQ_W-1:0] cacq_s1;
  reg [PZL_CPR_RING_SUM_W-1:0] ring_sum_s1;
  reg [    PZL_LOCK_CFG_W-1:0] clock_cfg_s1;
  reg [        PZL_DATA_W-1:0] x_i_s1;
  reg [        PZL_DATA_W-1:0] x_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  // pipeline valid
  reg [PZL_CPR_READBACK_STAGE:2] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(PZL_CPR_READBACK_STAGE - 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[PZL_CPR_READBACK_STAGE-1:2], valid_s1};
    end
  end

  // one clock gate per stage, open when a token enters the stage
  wire [PZL_CPR_READBACK_STAGE:1] stage_enable = {
    valid_pipe[PZL_CPR_READBACK_STAGE-1:2], valid_s1, valid_s0
  };
  wire [PZL_CPR_READBACK_STAGE:1] stage_clk;

  genvar stage;

  generate
    for (stage = 1; stage <= PZL_CPR_READBACK_STAGE; stage = stage + 1) begin : g_stage
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_enable[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  always @(posedge stage_clk[1]) begin
    token_s1     <= {slot_s0, first_s0, apply_s0, tlock_s0};
    mod_s1       <= mod_s0;
    gain_s1      <= gain_s0;
    cacq_s1      <= cacq_s0;
    ring_sum_s1  <= ring_sum_s0;
    clock_cfg_s1 <= clock_cfg_s0;
    x_i_s1       <= x_i_s0;
    x_q_s1       <= x_q_s0;
  end

  // carried token, then its slot alone after the output
  wire [TOKEN_W-1:0] token_pipe[1:PZL_CPR_OUT_STAGE];
  wire [SLOT_W-1:0] slot_pipe[PZL_CPR_OUT_STAGE:PZL_CPR_READBACK_STAGE];

  assign token_pipe[1] = token_s1;
  assign slot_pipe[PZL_CPR_OUT_STAGE] = token_pipe[PZL_CPR_OUT_STAGE][TOKEN_W-1-:SLOT_W];

  generate
    for (stage = 2; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin : g_token
      reg [TOKEN_W-1:0] token_q;

      always @(posedge stage_clk[stage]) begin
        token_q <= token_pipe[stage-1];
      end

      assign token_pipe[stage] = token_q;
    end

    for (
        stage = PZL_CPR_OUT_STAGE + 1; stage <= PZL_CPR_READBACK_STAGE; stage = stage + 1
    ) begin : g_slot
      reg [SLOT_W-1:0] slot_q;

      always @(posedge stage_clk[stage]) begin
        slot_q <= slot_pipe[stage-1];
      end

      assign slot_pipe[stage] = slot_q;
    end
  endgenerate

  // loop state, filter and acquisition
  // the sine table reads only the top bits of the phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PZL_CPR_PHASE_W-1:0] phase_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PZL_CPR_METRIC_W-1:0] metric_s1;
  wire                        lock_s1;
  wire [   PZL_CPR_ERR_W-1:0] prev_i_s1;
  wire [   PZL_CPR_ERR_W-1:0] prev_q_s1;
  wire [   PZL_CPR_ERR_W-1:0] error_s11;
  wire                        lock_s11;
  wire                        acq_s11;
  wire                        clock_s13;
  wire                        lock_s14;
  wire [PZL_CPR_METRIC_W-1:0] metric_s14;
  wire [   PZL_CPR_ERR_W-1:0] y_i_s14;
  wire [   PZL_CPR_ERR_W-1:0] y_q_s14;
  wire [    PZL_CPR_FD_W-1:0] w_i_s14;
  wire [    PZL_CPR_FD_W-1:0] w_q_s14;
  wire [          SLOT_W-1:0] slot_s14 = slot_pipe[PZL_CPR_WRITE_STAGE];
  wire                        write_s14 = valid_pipe[PZL_CPR_WRITE_STAGE];
  wire [          SLOT_W-1:0] slot_s15 = slot_pipe[PZL_CPR_READBACK_STAGE];
  wire                        write_s15 = valid_pipe[PZL_CPR_READBACK_STAGE];

  pzl_cpr_loop #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_clk (stage_clk),
      .pre_valid (ted_pre_valid),
      .pre_slot  (ted_pre_slot),
      .first_s0  (first_s0),
      .mod_s1    (mod_s1),
      .gain_s1   (gain_s1),
      .cacq_s1   (cacq_s1),
      .error_s11 (error_s11),
      .lock_s11  (lock_s11),
      .acq_s11   (acq_s11),
      .write_s14 (write_s14),
      .slot_s14  (slot_s14),
      .write_s15 (write_s15),
      .slot_s15  (slot_s15),
      .lock_s14  (lock_s14),
      .metric_s14(metric_s14),
      .y_i_s14   (y_i_s14),
      .y_q_s14   (y_q_s14),
      .w_i_s14   (w_i_s14),
      .w_q_s14   (w_q_s14),
      .phase_s1  (phase_s1),
      .metric_s1 (metric_s1),
      .lock_s1   (lock_s1),
      .prev_i_s1 (prev_i_s1),
      .prev_q_s1 (prev_q_s1),
      .clock_s13 (clock_s13),
      .freq_state(cpr_freq),
      .lock_state(cpr_lock),
      .acq_state (cpr_acquiring)
  );

  // s1: table lookup
  wire [                 1:0] quadrant_s1 = phase_s1[PZL_CPR_PHASE_W-1-:2];
  wire [PZL_SINE_INDEX_W-1:0] offset_s1 = phase_s1[PZL_CPR_INDEX_MSB-:PZL_SINE_INDEX_W];
  wire [PZL_SINE_INDEX_W-1:0] sine_index_s1 = quadrant_s1[0] ? ~offset_s1 : offset_s1;
  reg  [PZL_SINE_VALUE_W-1:0] sine_magnitude_s2;
  reg  [PZL_SINE_VALUE_W-1:0] cosine_magnitude_s2;
  reg                         sine_negative_s2;
  reg                         cosine_negative_s2;
  reg  [      PZL_DATA_W-1:0] x_i_s2;
  reg  [      PZL_DATA_W-1:0] x_q_s2;

  always @(posedge stage_clk[2]) begin
    sine_magnitude_s2   <= pzl_sine_value(sine_index_s1);
    cosine_magnitude_s2 <= pzl_sine_value(~sine_index_s1);
    sine_negative_s2    <= quadrant_s1[1];
    cosine_negative_s2  <= quadrant_s1[1] ^ quadrant_s1[0];
    x_i_s2              <= x_i_s1;
    x_q_s2              <= x_q_s1;
  end

  // s2: signed sine and cosine
  reg signed [PZL_CPR_TRIG_W-1:0] sine_s3;
  reg signed [PZL_CPR_TRIG_W-1:0] cosine_s3;
  reg signed [    PZL_DATA_W-1:0] x_i_s3;
  reg signed [    PZL_DATA_W-1:0] x_q_s3;

  always @(posedge stage_clk[3]) begin
    sine_s3 <= sine_negative_s2 ? -$signed(
        {1'b0, sine_magnitude_s2}
    ) : $signed(
        {1'b0, sine_magnitude_s2}
    );
    cosine_s3 <= cosine_negative_s2 ? -$signed(
        {1'b0, cosine_magnitude_s2}
    ) : $signed(
        {1'b0, cosine_magnitude_s2}
    );
    x_i_s3 <= x_i_s2;
    x_q_s3 <= x_q_s2;
  end

  // s3: derotation products
  reg signed [PZL_CPR_PROD_W-1:0] product_i_cos_s4;
  reg signed [PZL_CPR_PROD_W-1:0] product_q_sin_s4;
  reg signed [PZL_CPR_PROD_W-1:0] product_q_cos_s4;
  reg signed [PZL_CPR_PROD_W-1:0] product_i_sin_s4;

  always @(posedge stage_clk[4]) begin
    product_i_cos_s4 <= x_i_s3 * cosine_s3;
    product_q_sin_s4 <= x_q_s3 * sine_s3;
    product_q_cos_s4 <= x_q_s3 * cosine_s3;
    product_i_sin_s4 <= x_i_s3 * sine_s3;
  end

  // s4: sums
  reg signed [PZL_CPR_PROD_W-1:0] sum_i_s5;
  reg signed [PZL_CPR_PROD_W-1:0] sum_q_s5;

  always @(posedge stage_clk[5]) begin
    sum_i_s5 <= product_i_cos_s4 + product_q_sin_s4;
    sum_q_s5 <= product_q_cos_s4 - product_i_sin_s4;
  end

  // s5: round and saturate
  function [PZL_DATA_W-1:0] round_saturate;
    input signed [PZL_CPR_PROD_W-1:0] sum;
    reg signed [PZL_CPR_HALF_W-1:0] half_steps;
    reg signed [PZL_CPR_HALF_W-1:0] rounded;
    begin
      half_steps = {sum[PZL_CPR_PROD_W-1], sum[PZL_CPR_PROD_W-1:PZL_CPR_ROUND_SHIFT-1]};
      rounded = (half_steps + 1) >>> 1;
      if (rounded > $signed(
              {{(PZL_CPR_HALF_W - PZL_DATA_W + 1) {1'b0}}, {(PZL_DATA_W - 1) {1'b1}}}
          )) begin
        round_saturate = {1'b0, {(PZL_DATA_W - 1) {1'b1}}};
      end else if (rounded < $signed(
              {{(PZL_CPR_HALF_W - PZL_DATA_W + 1) {1'b1}}, {(PZL_DATA_W - 1) {1'b0}}}
          )) begin
        round_saturate = {1'b1, {(PZL_DATA_W - 1) {1'b0}}};
      end else begin
        round_saturate = rounded[PZL_DATA_W-1:0];
      end
    end
  endfunction

  reg signed [PZL_DATA_W-1:0] z_i_s6;
  reg signed [PZL_DATA_W-1:0] z_q_s6;

  always @(posedge stage_clk[6]) begin
    z_i_s6 <= round_saturate(sum_i_s5);
    z_q_s6 <= round_saturate(sum_q_s5);
  end

  // z held until the output token
  wire [PZL_DATA_W-1:0] z_i_pipe[6:PZL_CPR_OUT_STAGE];
  wire [PZL_DATA_W-1:0] z_q_pipe[6:PZL_CPR_OUT_STAGE];

  assign z_i_pipe[6] = z_i_s6;
  assign z_q_pipe[6] = z_q_s6;

  generate
    for (stage = 7; stage <= PZL_CPR_OUT_STAGE; stage = stage + 1) begin : g_symbol
      reg [PZL_DATA_W-1:0] z_i_q;
      reg [PZL_DATA_W-1:0] z_q_q;

      always @(posedge stage_clk[stage]) begin
        z_i_q <= z_i_pipe[stage-1];
        z_q_q <= z_q_pipe[stage-1];
      end

      assign z_i_pipe[stage] = z_i_q;
      assign z_q_pipe[stage] = z_q_q;
    end
  endgenerate

  // decisions, detectors and lock vote
  pzl_cpr_detect u_detect (
      .clk         (clk),
      .stage_enable(stage_enable[PZL_CPR_WRITE_STAGE:2]),
      .mod_s1      (mod_s1),
      .ring_sum_s1 (ring_sum_s1),
      .clock_cfg_s1(clock_cfg_s1),
      .metric_s1   (metric_s1),
      .lock_s1     (lock_s1),
      .prev_i_s1   (prev_i_s1),
      .prev_q_s1   (prev_q_s1),
      .z_i_s6      (z_i_s6),
      .z_q_s6      (z_q_s6),
      .acq_s11     (acq_s11),
      .error_s11   (error_s11),
      .lock_s11    (lock_s11),
      .lock_s14    (lock_s14),
      .metric_s14  (metric_s14),
      .y_i_s14     (y_i_s14),
      .y_q_s14     (y_q_s14),
      .w_i_s14     (w_i_s14),
      .w_q_s14     (w_q_s14)
  );

  // output token
  wire [TOKEN_W-1:0] token_s13 = token_pipe[PZL_CPR_OUT_STAGE];

  // next cycle's token, for the read one cycle ahead in pzl_demap
  assign cpr_pre_valid = valid_pipe[PZL_CPR_OUT_STAGE-1];
  assign cpr_pre_slot  = token_pipe[PZL_CPR_OUT_STAGE-1][TOKEN_W-1-:SLOT_W];

  assign cpr_valid     = valid_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_slot      = token_s13[TOKEN_W-1-:SLOT_W];
  assign cpr_first     = token_s13[2];
  assign cpr_apply     = token_s13[1];
  assign cpr_tlock     = token_s13[0];
  assign cpr_clock     = clock_s13;
  assign cpr_i         = z_i_pipe[PZL_CPR_OUT_STAGE];
  assign cpr_q         = z_q_pipe[PZL_CPR_OUT_STAGE];

endmodule
