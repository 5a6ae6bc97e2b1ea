module pzl_ingress (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tuser,
    ing_tready,
    ctx_shadow_cfg,
    ctx_direct_apply,
    ctx_agc,
    ctx_resync,
    ctx_align_hold,
    itp_mark_valid,
    itp_mark_slot,
    itp_mark_target,
    ing_valid,
    ing_slot,
    ing_first,
    ing_apply,
    ing_scnt,
    ing_i,
    ing_q,
    ing_gap_valid,
    ing_gap_slot,
    ing_slot_error,
    ing_aligned,
    ing_resync_busy,
    ing_idle,
    ing_applied_valid,
    ing_applied_slot,
    ing_active_enable,
    ing_agc_gain
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_ingress_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam CFG_W = 32;
  localparam AGC_W = 32;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire s_axis_tvalid;
  input wire [PZL_TDATA_W-1:0] s_axis_tdata;
  input wire [SLOT_W-1:0] s_axis_tuser;
  output wire ing_tready;

  input wire [CFG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  input wire [NUM_CARRIERS-1:0] ctx_direct_apply;
  input wire [AGC_W-1:0] ctx_agc;
  input wire ctx_resync;
  input wire ctx_align_hold;

  input wire itp_mark_valid;
  input wire [SLOT_W-1:0] itp_mark_slot;
  input wire [PZL_SCNT_W-1:0] itp_mark_target;

  output wire ing_valid;
  output wire [SLOT_W-1:0] ing_slot;
  output wire ing_first;
  output wire ing_apply;
  output wire [PZL_SCNT_W-1:0] ing_scnt;
  output wire [PZL_IQ_W-1:0] ing_i;
  output wire [PZL_IQ_W-1:0] ing_q;

  output wire ing_gap_valid;
  output wire [SLOT_W-1:0] ing_gap_slot;
  output wire ing_slot_error;

  output wire ing_aligned;
  output wire ing_resync_busy;
  output wire ing_idle;

  output wire ing_applied_valid;
  output wire [SLOT_W-1:0] ing_applied_slot;
  output wire [NUM_CARRIERS-1:0] ing_active_enable;
  output wire [PZL_ING_GAIN_W*NUM_CARRIERS-1:0] ing_agc_gain;

  genvar carrier;

  // slot counter and resync
  reg ing_tready_q;
  reg ing_aligned_q;
  reg ing_resync_busy_q;
  reg [SLOT_W-1:0] ing_counter_q;
  reg [SLOT_W-1:0] ing_stop_count_q;

  wire ing_stopped_s0;
  wire ing_accept_s0;
  wire ing_align_s0;
  wire ing_process_s0;
  wire [SLOT_W-1:0] ing_slot_s0;

  assign ing_stopped_s0 = ctx_resync || (ing_stop_count_q != {SLOT_W{1'b0}});
  assign ing_accept_s0 = s_axis_tvalid && ing_tready_q;
  assign ing_align_s0 = !ing_aligned_q && !ing_stopped_s0 && !ctx_align_hold && ing_accept_s0;
  assign ing_process_s0 = (ing_aligned_q && !ing_stopped_s0) || ing_align_s0;
  assign ing_slot_s0 = ing_aligned_q ? ing_counter_q : s_axis_tuser;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_tready_q <= 1'b0;
      ing_aligned_q <= 1'b0;
      ing_resync_busy_q <= 1'b0;
      ing_counter_q <= {SLOT_W{1'b0}};
      ing_stop_count_q <= {SLOT_W{1'b0}};
    end else begin
      ing_tready_q <= 1'b1;

      if (ctx_resync) begin
        ing_aligned_q <= 1'b0;
        ing_resync_busy_q <= 1'b1;
        ing_stop_count_q <= LAST_SLOT;
      end else begin
        if (ing_stop_count_q != {SLOT_W{1'b0}}) begin
          ing_stop_count_q <= ing_stop_count_q - 1'b1;
        end
        if (ing_align_s0) begin
          ing_aligned_q <= 1'b1;
          ing_resync_busy_q <= 1'b0;
        end
      end

      if (ing_process_s0) begin
        ing_counter_q <= ing_slot_s0 + 1'b1;
      end
    end
  end

  assign ing_tready = ing_tready_q;
  assign ing_aligned = ing_aligned_q;
  assign ing_resync_busy = ctx_resync || ing_resync_busy_q;

  // no dependence on ctx_align_hold, which pzl_ctx may derive from this output
  assign ing_idle = (ing_stop_count_q != {SLOT_W{1'b0}}) || (!ing_aligned_q && !ing_accept_s0);

  // per-carrier flags and the gain readback row, the count and target are in arrays below
  reg [NUM_CARRIERS-1:0] ing_enable_q;
  reg [NUM_CARRIERS-1:0] ing_started_q;
  reg [NUM_CARRIERS-1:0] ing_armed_q;
  reg [PZL_ING_GAIN_W*NUM_CARRIERS-1:0] ing_gain_q;

  assign ing_active_enable = ing_enable_q;
  assign ing_agc_gain = ing_gain_q;

  // array reads in the arrival cycle with the adopted slot
  wire ing_read_s0;
  wire ing_mark_hit_s0;
  wire ing_target_read_s0;

  assign ing_read_s0 = ing_process_s0 && ing_enable_q[ing_slot_s0];
  assign ing_mark_hit_s0 = itp_mark_valid && (itp_mark_slot == ing_slot_s0);
  assign ing_target_read_s0 = ing_read_s0 && !ing_mark_hit_s0;

  // input register
  reg ing_process_s1;
  reg ing_enable_s1;
  reg ing_mark_hit_s1;
  reg [PZL_SCNT_W-1:0] ing_mark_target_s1;
  reg ing_tvalid_s1;
  reg [SLOT_W-1:0] ing_slot_s1;
  reg [SLOT_W-1:0] ing_tuser_s1;
  reg [PZL_TDATA_W-1:0] ing_tdata_s1;
  reg [AGC_W-1:0] ing_agc_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_process_s1 <= 1'b0;
      ing_enable_s1 <= 1'b0;
    end else begin
      ing_process_s1 <= ing_process_s0;
      ing_enable_s1 <= ing_enable_q[ing_slot_s0];
    end
  end

  wire ing_clk_s1;

  pzl_clock_gate u_gate_s1 (
      .clk        (clk),
      .enable     (ing_process_s0),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s1)
  );

  always @(posedge ing_clk_s1) begin
    ing_tvalid_s1 <= s_axis_tvalid;
    ing_slot_s1 <= ing_slot_s0;
    ing_tuser_s1 <= s_axis_tuser;
    ing_tdata_s1 <= s_axis_tdata;
    ing_agc_s1 <= ctx_agc;
    ing_mark_hit_s1 <= ing_mark_hit_s0;
    ing_mark_target_s1 <= itp_mark_target;
  end

  // classification and apply decision
  wire ing_carrier_on_s1;
  wire ing_real_s1;
  wire ing_mismatch_s1;
  wire ing_started_s1;
  wire ing_armed_s1;
  wire [PZL_SCNT_W-1:0] ing_count_s1;
  wire [PZL_SCNT_W-1:0] ing_target_s1;
  wire [PZL_ING_GAIN_W-1:0] ing_gain_s1;
  wire ing_match_s1;
  wire ing_new_enable_s1;
  wire ing_token_s1;

  assign ing_carrier_on_s1 = ing_process_s1 && ing_enable_s1;
  assign ing_mismatch_s1 = ing_tuser_s1 != ing_slot_s1;
  assign ing_real_s1 = ing_tvalid_s1 && !ing_mismatch_s1;

  // the count array is written by the token two stages on, the target array by the mark
  wire ing_count_write_s2;
  wire [SLOT_W-1:0] ing_count_write_slot_s2;
  wire [PZL_SCNT_W-1:0] ing_count_next_s2;
  wire [PZL_SCNT_W-1:0] ing_count_stored_s1;
  wire [PZL_SCNT_W-1:0] ing_target_stored_s1;

  pzl_ram_1r1w #(
      .WIDTH(PZL_SCNT_W),
      .DEPTH(NUM_CARRIERS)
  ) u_count (
      .clk    (clk),
      .rd_en  (ing_read_s0),
      .rd_addr(ing_slot_s0),
      .rd_data(ing_count_stored_s1),
      .wr_en  (ing_count_write_s2),
      .wr_addr(ing_count_write_slot_s2),
      .wr_data(ing_count_next_s2)
  );

  // a mark in the read's own cycle is not in the array yet, so it is taken from the register
  pzl_ram_1r1w #(
      .WIDTH(PZL_SCNT_W),
      .DEPTH(NUM_CARRIERS)
  ) u_target (
      .clk    (clk),
      .rd_en  (ing_target_read_s0),
      .rd_addr(ing_slot_s0),
      .rd_data(ing_target_stored_s1),
      .wr_en  (itp_mark_valid),
      .wr_addr(itp_mark_slot),
      .wr_data(itp_mark_target)
  );

  // started and armed are the valid bits of the two words
  assign ing_started_s1 = ing_started_q[ing_slot_s1];
  assign ing_armed_s1 = ing_armed_q[ing_slot_s1];
  assign ing_count_s1 = ing_started_s1 ? ing_count_stored_s1 : {PZL_SCNT_W{1'b0}};
  assign ing_target_s1 = ing_mark_hit_s1 ? ing_mark_target_s1 : ing_target_stored_s1;
  assign ing_gain_s1 = ing_started_s1 ? ing_gain_q[ing_slot_s1*PZL_ING_GAIN_W+:PZL_ING_GAIN_W] :
                                        PZL_ING_GAIN_ONE;

  assign ing_match_s1 = ing_carrier_on_s1 && ing_armed_s1 && (ing_count_s1 == ing_target_s1);
  assign ing_new_enable_s1 = ctx_shadow_cfg[ing_slot_s1*CFG_W+PZL_CFG_ENABLE_BIT];
  assign ing_token_s1 = ing_carrier_on_s1 && (!ing_match_s1 || ing_new_enable_s1);

  // decision register
  reg ing_token_s2;
  reg ing_apply_s2;
  reg ing_new_enable_s2;
  reg ing_gap_s2;
  reg ing_slot_error_s2;
  reg [SLOT_W-1:0] ing_slot_s2;
  reg ing_first_s2;
  reg ing_update_s2;
  reg [PZL_SCNT_W-1:0] ing_count_s2;
  reg signed [PZL_IQ_W-1:0] ing_i_s2;
  reg signed [PZL_IQ_W-1:0] ing_q_s2;
  reg [PZL_ING_GAIN_W-1:0] ing_gain_s2;
  reg [PZL_AGC_REF_W-1:0] ing_ref_s2;
  reg [PZL_AGC_RATE_W-1:0] ing_rate_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_token_s2 <= 1'b0;
      ing_apply_s2 <= 1'b0;
      ing_new_enable_s2 <= 1'b0;
      ing_gap_s2 <= 1'b0;
      ing_slot_error_s2 <= 1'b0;
      ing_slot_s2 <= {SLOT_W{1'b0}};
    end else begin
      ing_token_s2 <= ing_token_s1;
      ing_apply_s2 <= ing_match_s1;
      ing_new_enable_s2 <= ing_new_enable_s1;
      ing_gap_s2 <= ing_token_s1 && !ing_tvalid_s1;
      ing_slot_error_s2 <= ing_process_s1 && ing_tvalid_s1 && ing_mismatch_s1;
      if (ing_process_s1) begin
        ing_slot_s2 <= ing_slot_s1;
      end
    end
  end

  wire ing_clk_s2;

  pzl_clock_gate u_gate_s2 (
      .clk        (clk),
      .enable     (ing_token_s1),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s2)
  );

  always @(posedge ing_clk_s2) begin
    ing_first_s2 <= !ing_started_s1;
    ing_update_s2 <= ing_real_s1 && !ing_agc_s1[PZL_AGC_FREEZE_BIT];
    ing_count_s2 <= ing_count_s1;
    ing_i_s2 <= ing_real_s1 ? ing_tdata_s1[PZL_IQ_W-1:0] : {PZL_IQ_W{1'b0}};
    ing_q_s2 <= ing_real_s1 ? ing_tdata_s1[PZL_TDATA_W-1:PZL_IQ_W] : {PZL_IQ_W{1'b0}};
    ing_gain_s2 <= ing_gain_s1;
    ing_ref_s2 <= ing_agc_s1[PZL_AGC_REF_LSB+:PZL_AGC_REF_W];
    ing_rate_s2 <= ing_agc_s1[PZL_AGC_RATE_LSB+:PZL_AGC_RATE_W];
  end

  assign ing_count_write_s2 = ing_token_s2;
  assign ing_count_write_slot_s2 = ing_slot_s2;
  assign ing_count_next_s2 = ing_count_s2 + 1'b1;

  assign ing_gap_valid = ing_gap_s2;
  assign ing_gap_slot = ing_slot_s2;
  assign ing_slot_error = ing_slot_error_s2;
  assign ing_applied_valid = ing_apply_s2;
  assign ing_applied_slot = ing_slot_s2;

  // gain multiply with the rounding term added in
  wire [PZL_ING_GAIN_EXP_W-1:0] ing_exp_s2;
  wire signed [PZL_ING_MANT_W:0] ing_mant_s2;
  wire signed [PZL_ING_PRODUCT_W-1:0] ing_round_s2;
  wire signed [PZL_ING_PRODUCT_W-1:0] ing_product_i_s2;
  wire signed [PZL_ING_PRODUCT_W-1:0] ing_product_q_s2;

  assign ing_exp_s2 = ing_gain_s2[PZL_ING_GAIN_W-1:PZL_ING_GAIN_FRAC_W];
  assign ing_mant_s2 = {2'b01, ing_gain_s2[PZL_ING_GAIN_FRAC_W-1:0]};
  assign ing_round_s2 = {{(PZL_ING_PRODUCT_W - 1) {1'b0}}, 1'b1} <<
      (PZL_ING_SHIFT_BASE - 1 - ing_exp_s2);
  assign ing_product_i_s2 = ing_i_s2 * ing_mant_s2 + ing_round_s2;
  assign ing_product_q_s2 = ing_q_s2 * ing_mant_s2 + ing_round_s2;

  reg ing_token_s3;
  reg ing_first_s3;
  reg ing_apply_s3;
  reg ing_update_s3;
  reg [SLOT_W-1:0] ing_slot_s3;
  reg [PZL_SCNT_W-1:0] ing_count_s3;
  reg signed [PZL_ING_PRODUCT_W-1:0] ing_product_i_s3;
  reg signed [PZL_ING_PRODUCT_W-1:0] ing_product_q_s3;
  reg [PZL_ING_GAIN_W-1:0] ing_gain_s3;
  reg [PZL_AGC_REF_W-1:0] ing_ref_s3;
  reg [PZL_AGC_RATE_W-1:0] ing_rate_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_token_s3 <= 1'b0;
    end else begin
      ing_token_s3 <= ing_token_s2;
    end
  end

  wire ing_clk_s3;

  pzl_clock_gate u_gate_s3 (
      .clk        (clk),
      .enable     (ing_token_s2),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s3)
  );

  always @(posedge ing_clk_s3) begin
    ing_first_s3 <= ing_first_s2;
    ing_apply_s3 <= ing_apply_s2;
    ing_update_s3 <= ing_update_s2;
    ing_slot_s3 <= ing_slot_s2;
    ing_count_s3 <= ing_count_s2;
    ing_product_i_s3 <= ing_product_i_s2;
    ing_product_q_s3 <= ing_product_q_s2;
    ing_gain_s3 <= ing_gain_s2;
    ing_ref_s3 <= ing_ref_s2;
    ing_rate_s3 <= ing_rate_s2;
  end

  // shift and saturate to Q1.11
  localparam signed [PZL_ING_PRODUCT_W-1:0] SAMPLE_MAX = (1 << (PZL_IQ_W - 1)) - 1;
  localparam signed [PZL_ING_PRODUCT_W-1:0] SAMPLE_MIN = -(1 << (PZL_IQ_W - 1));

  wire [PZL_ING_GAIN_EXP_W:0] ing_shift_s3;
  wire signed [PZL_ING_PRODUCT_W-1:0] ing_shifted_i_s3;
  wire signed [PZL_ING_PRODUCT_W-1:0] ing_shifted_q_s3;
  wire [PZL_IQ_W-1:0] ing_sat_i_s3;
  wire [PZL_IQ_W-1:0] ing_sat_q_s3;

  assign ing_shift_s3 = PZL_ING_SHIFT_BASE - ing_gain_s3[PZL_ING_GAIN_W-1:PZL_ING_GAIN_FRAC_W];
  assign ing_shifted_i_s3 = ing_product_i_s3 >>> ing_shift_s3;
  assign ing_shifted_q_s3 = ing_product_q_s3 >>> ing_shift_s3;

  assign ing_sat_i_s3 = (ing_shifted_i_s3 > SAMPLE_MAX) ? SAMPLE_MAX[PZL_IQ_W-1:0] :
                        (ing_shifted_i_s3 < SAMPLE_MIN) ? SAMPLE_MIN[PZL_IQ_W-1:0] :
                        ing_shifted_i_s3[PZL_IQ_W-1:0];
  assign ing_sat_q_s3 = (ing_shifted_q_s3 > SAMPLE_MAX) ? SAMPLE_MAX[PZL_IQ_W-1:0] :
                        (ing_shifted_q_s3 < SAMPLE_MIN) ? SAMPLE_MIN[PZL_IQ_W-1:0] :
                        ing_shifted_q_s3[PZL_IQ_W-1:0];

  // token register
  reg ing_token_s4;
  reg ing_first_s4;
  reg ing_apply_s4;
  reg ing_update_s4;
  reg [SLOT_W-1:0] ing_slot_s4;
  reg [PZL_SCNT_W-1:0] ing_count_s4;
  reg signed [PZL_IQ_W-1:0] ing_i_s4;
  reg signed [PZL_IQ_W-1:0] ing_q_s4;
  reg [PZL_ING_GAIN_W-1:0] ing_gain_s4;
  reg [PZL_AGC_REF_W-1:0] ing_ref_s4;
  reg [PZL_AGC_RATE_W-1:0] ing_rate_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_token_s4 <= 1'b0;
    end else begin
      ing_token_s4 <= ing_token_s3;
    end
  end

  wire ing_clk_s4;

  pzl_clock_gate u_gate_s4 (
      .clk        (clk),
      .enable     (ing_token_s3),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s4)
  );

  always @(posedge ing_clk_s4) begin
    ing_first_s4 <= ing_first_s3;
    ing_apply_s4 <= ing_apply_s3;
    ing_update_s4 <= ing_update_s3;
    ing_slot_s4 <= ing_slot_s3;
    ing_count_s4 <= ing_count_s3;
    ing_i_s4 <= ing_sat_i_s3;
    ing_q_s4 <= ing_sat_q_s3;
    ing_gain_s4 <= ing_gain_s3;
    ing_ref_s4 <= ing_ref_s3;
    ing_rate_s4 <= ing_rate_s3;
  end

  assign ing_valid = ing_token_s4;
  assign ing_slot = ing_slot_s4;
  assign ing_first = ing_first_s4;
  assign ing_apply = ing_apply_s4;
  assign ing_scnt = ing_count_s4;
  assign ing_i = ing_i_s4;
  assign ing_q = ing_q_s4;

  // level detector
  reg ing_token_s5;
  reg ing_update_s5;
  reg [SLOT_W-1:0] ing_slot_s5;
  reg [PZL_ING_MAG_W-1:0] ing_mag_i_s5;
  reg [PZL_ING_MAG_W-1:0] ing_mag_q_s5;
  reg [PZL_ING_GAIN_W-1:0] ing_gain_s5;
  reg [PZL_AGC_REF_W-1:0] ing_ref_s5;
  reg [PZL_AGC_RATE_W-1:0] ing_rate_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_token_s5 <= 1'b0;
    end else begin
      ing_token_s5 <= ing_token_s4;
    end
  end

  wire ing_clk_s5;

  pzl_clock_gate u_gate_s5 (
      .clk        (clk),
      .enable     (ing_token_s4),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s5)
  );

  always @(posedge ing_clk_s5) begin
    ing_update_s5 <= ing_update_s4;
    ing_slot_s5 <= ing_slot_s4;
    ing_mag_i_s5 <= ing_i_s4[PZL_IQ_W-1] ? -ing_i_s4 : ing_i_s4;
    ing_mag_q_s5 <= ing_q_s4[PZL_IQ_W-1] ? -ing_q_s4 : ing_q_s4;
    ing_gain_s5 <= ing_gain_s4;
    ing_ref_s5 <= ing_ref_s4;
    ing_rate_s5 <= ing_rate_s4;
  end

  // level error
  reg ing_token_s6;
  reg ing_update_s6;
  reg [SLOT_W-1:0] ing_slot_s6;
  reg signed [PZL_ING_ERROR_W-1:0] ing_error_s6;
  reg [PZL_ING_GAIN_W-1:0] ing_gain_s6;
  reg [PZL_AGC_RATE_W-1:0] ing_rate_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_token_s6 <= 1'b0;
    end else begin
      ing_token_s6 <= ing_token_s5;
    end
  end

  wire ing_clk_s6;

  pzl_clock_gate u_gate_s6 (
      .clk        (clk),
      .enable     (ing_token_s5),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s6)
  );

  always @(posedge ing_clk_s6) begin
    ing_update_s6 <= ing_update_s5;
    ing_slot_s6 <= ing_slot_s5;
    ing_error_s6 <= $signed({1'b0, ing_ref_s5}) - $signed({2'b00, ing_mag_i_s5}) -
        $signed({2'b00, ing_mag_q_s5});
    ing_gain_s6 <= ing_gain_s5;
    ing_rate_s6 <= ing_rate_s5;
  end

  // loop step
  reg ing_token_s7;
  reg ing_update_s7;
  reg [SLOT_W-1:0] ing_slot_s7;
  reg signed [PZL_ING_ERROR_W-1:0] ing_step_s7;
  reg [PZL_ING_GAIN_W-1:0] ing_gain_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_token_s7 <= 1'b0;
    end else begin
      ing_token_s7 <= ing_token_s6;
    end
  end

  wire ing_clk_s7;

  pzl_clock_gate u_gate_s7 (
      .clk        (clk),
      .enable     (ing_token_s6),
      .test_enable(1'b0),
      .gated_clk  (ing_clk_s7)
  );

  always @(posedge ing_clk_s7) begin
    ing_update_s7 <= ing_update_s6;
    ing_slot_s7 <= ing_slot_s6;
    ing_step_s7 <= ing_error_s6 >>> ing_rate_s6;
    ing_gain_s7 <= ing_gain_s6;
  end

  // gain update and clamp
  wire signed [PZL_ING_UPDATE_W-1:0] ing_sum_s7;
  wire [PZL_ING_GAIN_W-1:0] ing_new_gain_s7;

  assign ing_sum_s7 = $signed({2'b00, ing_gain_s7}) +
      $signed({{(PZL_ING_UPDATE_W - PZL_ING_ERROR_W) {ing_step_s7[PZL_ING_ERROR_W-1]}}, ing_step_s7});
  assign ing_new_gain_s7 = !ing_update_s7 ? ing_gain_s7 :
                           ing_sum_s7[PZL_ING_UPDATE_W-1] ? {PZL_ING_GAIN_W{1'b0}} :
                           ing_sum_s7[PZL_ING_GAIN_W] ? PZL_ING_GAIN_MAX :
                           ing_sum_s7[PZL_ING_GAIN_W-1:0];

  // state write back
  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_carrier
      localparam [SLOT_W-1:0] CARRIER_SLOT = carrier;

      wire shadow_enable;
      wire direct;
      wire marked;
      wire token;
      wire arm;
      wire gain_write;

      assign shadow_enable = ctx_shadow_cfg[carrier*CFG_W+PZL_CFG_ENABLE_BIT];
      assign direct = ctx_direct_apply[carrier];
      assign marked = ing_apply_s2 && (ing_slot_s2 == CARRIER_SLOT);
      assign token = ing_token_s2 && (ing_slot_s2 == CARRIER_SLOT);
      assign arm = itp_mark_valid && (itp_mark_slot == CARRIER_SLOT);
      assign gain_write = ing_token_s7 && (ing_slot_s7 == CARRIER_SLOT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ing_enable_q[carrier] <= 1'b0;
          ing_started_q[carrier] <= 1'b0;
          ing_armed_q[carrier] <= 1'b0;
        end else begin
          if (token) begin
            ing_started_q[carrier] <= 1'b1;
          end

          if (arm) begin
            ing_armed_q[carrier] <= 1'b1;
          end

          if (direct) begin
            ing_enable_q[carrier] <= shadow_enable;
            ing_armed_q[carrier] <= 1'b0;
            if (!shadow_enable) begin
              ing_started_q[carrier] <= 1'b0;
            end
          end else if (marked) begin
            ing_enable_q[carrier] <= ing_new_enable_s2;
            ing_armed_q[carrier] <= 1'b0;
            if (!ing_new_enable_s2) begin
              ing_started_q[carrier] <= 1'b0;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ing_gain_q[carrier*PZL_ING_GAIN_W+:PZL_ING_GAIN_W] <= {PZL_ING_GAIN_W{1'b0}};
        end else if (gain_write) begin
          ing_gain_q[carrier*PZL_ING_GAIN_W+:PZL_ING_GAIN_W] <= ing_new_gain_s7;
        end
      end
    end
  endgenerate

endmodule
