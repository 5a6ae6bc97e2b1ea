module pzl_formal_iso_ingress (
    input wire [  1:0] sample_valid,
    input wire [ 47:0] sample_data,
    input wire [  5:0] sample_slot,
    input wire [511:0] shadow_cfg,
    input wire [ 15:0] direct_apply,
    input wire [ 31:0] agc,
    input wire         resync,
    input wire         align_hold,
    input wire [  1:0] mark_valid,
    input wire [  5:0] mark_slot,
    input wire [ 15:0] mark_target,
    input wire [  2:0] carrier_in
);

  `include "pzl_defs.vh"
  `include "pzl_ingress_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam COPIES = 2;
  localparam GAIN_W = PZL_ING_GAIN_W;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // carrier a, chosen once
  reg              started = 1'b0;
  reg [SLOT_W-1:0] carrier_q;
  wire [SLOT_W-1:0] carrier = started ? carrier_q : carrier_in;

  always @(posedge clk) begin
    started   <= 1'b1;
    carrier_q <= carrier;
  end

  // inputs registered so that they change at clock edges only
  reg [       COPIES-1:0] s_axis_tvalid;
  reg [           47:0] s_axis_tdata;
  reg [SLOT_W*COPIES-1:0] s_axis_tuser;
  reg [          511:0] ctx_shadow_cfg;
  reg [           15:0] ctx_direct_apply;
  reg [           31:0] ctx_agc;
  reg                   ctx_resync;
  reg                   ctx_align_hold;
  reg [       COPIES-1:0] itp_mark_valid;
  reg [SLOT_W*COPIES-1:0] itp_mark_slot;
  reg [           15:0] itp_mark_target;

  always @(posedge clk) begin
    s_axis_tvalid    <= sample_valid;
    s_axis_tdata     <= sample_data;
    s_axis_tuser     <= sample_slot;
    ctx_shadow_cfg   <= shadow_cfg;
    ctx_direct_apply <= direct_apply;
    ctx_agc          <= agc;
    ctx_resync       <= resync;
    ctx_align_hold   <= align_hold;
    itp_mark_valid   <= mark_valid;
    itp_mark_slot    <= mark_slot;
    itp_mark_target  <= mark_target;
  end

  // outputs per copy
  wire [COPIES-1:0] tready;
  wire [COPIES-1:0] token;
  wire [SLOT_W-1:0] token_slot  [COPIES];
  wire [COPIES-1:0] token_first;
  wire [COPIES-1:0] token_apply;
  wire [       7:0] token_count [COPIES];
  wire [      23:0] token_data  [COPIES];
  wire [COPIES-1:0] gap;
  wire [SLOT_W-1:0] gap_slot    [COPIES];
  wire [COPIES-1:0] slot_error;
  wire [COPIES-1:0] aligned;
  wire [COPIES-1:0] resync_busy;
  wire [COPIES-1:0] idle;
  wire [COPIES-1:0] applied;
  wire [SLOT_W-1:0] applied_slot[COPIES];
  wire [       7:0] active_enable[COPIES];
  wire [GAIN_W*NUM_CARRIERS-1:0] agc_gain[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    pzl_ingress #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_ingress (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axis_tvalid    (s_axis_tvalid[k]),
        .s_axis_tdata     (s_axis_tdata[24*k+:24]),
        .s_axis_tuser     (s_axis_tuser[SLOT_W*k+:SLOT_W]),
        .ing_tready       (tready[k]),
        .ctx_shadow_cfg   (ctx_shadow_cfg[256*k+:256]),
        .ctx_direct_apply (ctx_direct_apply[8*k+:8]),
        .ctx_agc          (ctx_agc),
        .ctx_resync       (ctx_resync),
        .ctx_align_hold   (ctx_align_hold),
        .itp_mark_valid   (itp_mark_valid[k]),
        .itp_mark_slot    (itp_mark_slot[SLOT_W*k+:SLOT_W]),
        .itp_mark_target  (itp_mark_target[8*k+:8]),
        .ing_valid        (token[k]),
        .ing_slot         (token_slot[k]),
        .ing_first        (token_first[k]),
        .ing_apply        (token_apply[k]),
        .ing_scnt         (token_count[k]),
        .ing_i            (token_data[k][11:0]),
        .ing_q            (token_data[k][23:12]),
        .ing_gap_valid    (gap[k]),
        .ing_gap_slot     (gap_slot[k]),
        .ing_slot_error   (slot_error[k]),
        .ing_aligned      (aligned[k]),
        .ing_resync_busy  (resync_busy[k]),
        .ing_idle         (idle[k]),
        .ing_applied_valid(applied[k]),
        .ing_applied_slot (applied_slot[k]),
        .ing_active_enable(active_enable[k]),
        .ing_agc_gain     (agc_gain[k])
    );
  end

  // carrier a's inputs equal in both copies, and the alignment sample while unaligned
  wire [SLOT_W-1:0] process_slot[COPIES];
  wire [COPIES-1:0] counter_aligned;

  assign process_slot[0] = g_copy[0].u_ingress.ing_slot_s0;
  assign process_slot[1] = g_copy[1].u_ingress.ing_slot_s0;
  assign counter_aligned = {g_copy[1].u_ingress.ing_aligned_q, g_copy[0].u_ingress.ing_aligned_q};

  wire sample_shared = process_slot[0] == carrier || process_slot[1] == carrier;
  wire mark_first = itp_mark_valid[0] && itp_mark_slot[0+:SLOT_W] == carrier;
  wire mark_second = itp_mark_valid[1] && itp_mark_slot[SLOT_W+:SLOT_W] == carrier;

  always @* begin
    if (sample_shared) begin
      assume (s_axis_tvalid[0] == s_axis_tvalid[1] && s_axis_tuser[2:0] == s_axis_tuser[5:3]
              && s_axis_tdata[23:0] == s_axis_tdata[47:24]);
    end
    if (counter_aligned != 2'b11) begin
      assume (s_axis_tvalid[0] == s_axis_tvalid[1] && s_axis_tuser[2:0] == s_axis_tuser[5:3]);
    end
    assume (ctx_shadow_cfg[32*carrier+:32] == ctx_shadow_cfg[256+32*carrier+:32]);
    assume (ctx_direct_apply[carrier] == ctx_direct_apply[8+carrier]);
    assume (mark_first == mark_second);
    if (mark_first) assume (itp_mark_target[7:0] == itp_mark_target[15:8]);
  end

  // gain multiply and gain update are cut, equal outputs for equal inputs
  wire [PZL_IQ_W-1:0] multiply_i[COPIES];
  wire [PZL_IQ_W-1:0] multiply_q[COPIES];
  wire [GAIN_W-1:0] multiply_gain[COPIES];
  wire [PZL_ING_PRODUCT_W-1:0] product_i[COPIES];
  wire [PZL_ING_PRODUCT_W-1:0] product_q[COPIES];
  wire update[COPIES];
  wire [GAIN_W-1:0] update_gain[COPIES];
  wire [PZL_ING_ERROR_W-1:0] update_step[COPIES];
  wire [GAIN_W-1:0] new_gain[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_cut
    assign multiply_i[k] = g_copy[k].u_ingress.ing_i_s2;
    assign multiply_q[k] = g_copy[k].u_ingress.ing_q_s2;
    assign multiply_gain[k] = g_copy[k].u_ingress.ing_gain_s2;
    assign product_i[k] = g_copy[k].u_ingress.ing_product_i_s2;
    assign product_q[k] = g_copy[k].u_ingress.ing_product_q_s2;
    assign update[k] = g_copy[k].u_ingress.ing_update_s7;
    assign update_gain[k] = g_copy[k].u_ingress.ing_gain_s7;
    assign update_step[k] = g_copy[k].u_ingress.ing_step_s7;
    assign new_gain[k] = g_copy[k].u_ingress.ing_new_gain_s7;
  end

  always @* begin
    if (multiply_i[0] == multiply_i[1] && multiply_gain[0] == multiply_gain[1]) assume (product_i[0] == product_i[1]);
    if (multiply_q[0] == multiply_q[1] && multiply_gain[0] == multiply_gain[1]) assume (product_q[0] == product_q[1]);
    if (update[0] == update[1] && update_gain[0] == update_gain[1] && update_step[0] == update_step[1]) begin
      assume (new_gain[0] == new_gain[1]);
    end
  end

  // carrier a's outputs
  wire token_shared[COPIES];
  wire gap_shared[COPIES];
  wire error_shared[COPIES];
  wire applied_shared[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_shared
    assign token_shared[k] = token[k] && token_slot[k] == carrier;
    assign gap_shared[k] = gap[k] && gap_slot[k] == carrier;
    assign error_shared[k] = slot_error[k] && gap_slot[k] == carrier;
    assign applied_shared[k] = applied[k] && applied_slot[k] == carrier;
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_ing_token: assert (token_shared[0] == token_shared[1] && (!token_shared[0]
          || (token_first[0] == token_first[1] && token_apply[0] == token_apply[1]
              && token_count[0] == token_count[1] && token_data[0] == token_data[1])));
      pzl_formal_iso_ing_report: assert (gap_shared[0] == gap_shared[1] && error_shared[0] == error_shared[1]
          && applied_shared[0] == applied_shared[1] && active_enable[0][carrier] == active_enable[1][carrier]
          && agc_gain[0][GAIN_W*carrier+:GAIN_W] == agc_gain[1][GAIN_W*carrier+:GAIN_W]);
      pzl_formal_iso_ing_global: assert (tready[0] == tready[1] && aligned[0] == aligned[1]
          && resync_busy[0] == resync_busy[1] && idle[0] == idle[1]);
    end
  end

`ifndef SPEC_ONLY
  // state of both copies, carrier a's rows and stages
  wire [       7:0] count_row   [COPIES];
  wire [       7:0] target_row  [COPIES];
  wire [COPIES-1:0] row_started;
  wire [COPIES-1:0] row_armed;
  wire [COPIES-1:0] at_s1;
  wire [COPIES-1:0] at_s2;
  wire [COPIES-1:0] at_s3;
  wire [COPIES-1:0] at_s4;
  wire [COPIES-1:0] at_s5;
  wire [COPIES-1:0] at_s6;
  wire [COPIES-1:0] at_s7;

  for (genvar k = 0; k < COPIES; k++) begin : g_state
    assign count_row[k] = g_copy[k].u_ingress.u_count.g_flops.row_data[8*carrier+:8];
    assign target_row[k] = g_copy[k].u_ingress.u_target.g_flops.row_data[8*carrier+:8];
    assign row_started[k] = g_copy[k].u_ingress.ing_started_q[carrier];
    assign row_armed[k] = g_copy[k].u_ingress.ing_armed_q[carrier];
    assign at_s1[k] = g_copy[k].u_ingress.ing_process_s1 && g_copy[k].u_ingress.ing_slot_s1 == carrier;
    assign at_s2[k] = g_copy[k].u_ingress.ing_token_s2 && g_copy[k].u_ingress.ing_slot_s2 == carrier;
    assign at_s3[k] = g_copy[k].u_ingress.ing_token_s3 && g_copy[k].u_ingress.ing_slot_s3 == carrier;
    assign at_s4[k] = g_copy[k].u_ingress.ing_token_s4 && g_copy[k].u_ingress.ing_slot_s4 == carrier;
    assign at_s5[k] = g_copy[k].u_ingress.ing_token_s5 && g_copy[k].u_ingress.ing_slot_s5 == carrier;
    assign at_s6[k] = g_copy[k].u_ingress.ing_token_s6 && g_copy[k].u_ingress.ing_slot_s6 == carrier;
    assign at_s7[k] = g_copy[k].u_ingress.ing_token_s7 && g_copy[k].u_ingress.ing_slot_s7 == carrier;
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_ing_counter_state: assert (
          g_copy[0].u_ingress.ing_aligned_q == g_copy[1].u_ingress.ing_aligned_q
          && g_copy[0].u_ingress.ing_resync_busy_q == g_copy[1].u_ingress.ing_resync_busy_q
          && g_copy[0].u_ingress.ing_counter_q == g_copy[1].u_ingress.ing_counter_q
          && g_copy[0].u_ingress.ing_stop_count_q == g_copy[1].u_ingress.ing_stop_count_q
          && g_copy[0].u_ingress.ing_tready_q == g_copy[1].u_ingress.ing_tready_q
          && g_copy[0].u_ingress.ing_process_s1 == g_copy[1].u_ingress.ing_process_s1
          && g_copy[0].u_ingress.ing_slot_s2 == g_copy[1].u_ingress.ing_slot_s2);
      if (g_copy[0].u_ingress.ing_process_s1) begin
        pzl_formal_iso_ing_process_state: assert (g_copy[0].u_ingress.ing_slot_s1 == g_copy[1].u_ingress.ing_slot_s1
            && g_copy[0].u_ingress.ing_agc_s1 == g_copy[1].u_ingress.ing_agc_s1);
      end

      pzl_formal_iso_ing_row_state: assert (row_started[0] == row_started[1] && row_armed[0] == row_armed[1]
          && g_copy[0].u_ingress.ing_enable_q[carrier] == g_copy[1].u_ingress.ing_enable_q[carrier]
          && g_copy[0].u_ingress.ing_gain_q[GAIN_W*carrier+:GAIN_W]
             == g_copy[1].u_ingress.ing_gain_q[GAIN_W*carrier+:GAIN_W]
          && (!row_started[0] || count_row[0] == count_row[1])
          && (!row_armed[0] || target_row[0] == target_row[1]));

      if (at_s1[0]) begin
        pzl_formal_iso_ing_s1_state: assert (
            g_copy[0].u_ingress.ing_enable_s1 == g_copy[1].u_ingress.ing_enable_s1
            && g_copy[0].u_ingress.ing_tvalid_s1 == g_copy[1].u_ingress.ing_tvalid_s1
            && g_copy[0].u_ingress.ing_tuser_s1 == g_copy[1].u_ingress.ing_tuser_s1
            && g_copy[0].u_ingress.ing_tdata_s1 == g_copy[1].u_ingress.ing_tdata_s1
            && g_copy[0].u_ingress.ing_mark_hit_s1 == g_copy[1].u_ingress.ing_mark_hit_s1
            && (!g_copy[0].u_ingress.ing_mark_hit_s1
                || g_copy[0].u_ingress.ing_mark_target_s1 == g_copy[1].u_ingress.ing_mark_target_s1)
            && (!g_copy[0].u_ingress.ing_enable_s1 || !row_started[0]
                || g_copy[0].u_ingress.ing_count_stored_s1 == g_copy[1].u_ingress.ing_count_stored_s1)
            && (!g_copy[0].u_ingress.ing_enable_s1 || !row_armed[0] || g_copy[0].u_ingress.ing_mark_hit_s1
                || g_copy[0].u_ingress.ing_target_stored_s1 == g_copy[1].u_ingress.ing_target_stored_s1));
      end

      if (g_copy[0].u_ingress.ing_slot_s2 == carrier) begin
        pzl_formal_iso_ing_s2_state: assert (
            g_copy[0].u_ingress.ing_token_s2 == g_copy[1].u_ingress.ing_token_s2
            && g_copy[0].u_ingress.ing_apply_s2 == g_copy[1].u_ingress.ing_apply_s2
            && g_copy[0].u_ingress.ing_gap_s2 == g_copy[1].u_ingress.ing_gap_s2
            && g_copy[0].u_ingress.ing_slot_error_s2 == g_copy[1].u_ingress.ing_slot_error_s2
            && (!g_copy[0].u_ingress.ing_apply_s2
                || g_copy[0].u_ingress.ing_new_enable_s2 == g_copy[1].u_ingress.ing_new_enable_s2));
      end
      if (at_s2[0]) begin
        pzl_formal_iso_ing_s2_data_state: assert (
            g_copy[0].u_ingress.ing_first_s2 == g_copy[1].u_ingress.ing_first_s2
            && g_copy[0].u_ingress.ing_update_s2 == g_copy[1].u_ingress.ing_update_s2
            && g_copy[0].u_ingress.ing_count_s2 == g_copy[1].u_ingress.ing_count_s2
            && g_copy[0].u_ingress.ing_i_s2 == g_copy[1].u_ingress.ing_i_s2
            && g_copy[0].u_ingress.ing_q_s2 == g_copy[1].u_ingress.ing_q_s2
            && g_copy[0].u_ingress.ing_gain_s2 == g_copy[1].u_ingress.ing_gain_s2
            && g_copy[0].u_ingress.ing_ref_s2 == g_copy[1].u_ingress.ing_ref_s2
            && g_copy[0].u_ingress.ing_rate_s2 == g_copy[1].u_ingress.ing_rate_s2);
      end

      pzl_formal_iso_ing_stage_state: assert (at_s3[0] == at_s3[1] && at_s4[0] == at_s4[1]
          && at_s5[0] == at_s5[1] && at_s6[0] == at_s6[1] && at_s7[0] == at_s7[1]);
      if (at_s3[0]) begin
        pzl_formal_iso_ing_s3_state: assert (
            g_copy[0].u_ingress.ing_first_s3 == g_copy[1].u_ingress.ing_first_s3
            && g_copy[0].u_ingress.ing_apply_s3 == g_copy[1].u_ingress.ing_apply_s3
            && g_copy[0].u_ingress.ing_update_s3 == g_copy[1].u_ingress.ing_update_s3
            && g_copy[0].u_ingress.ing_count_s3 == g_copy[1].u_ingress.ing_count_s3
            && g_copy[0].u_ingress.ing_product_i_s3 == g_copy[1].u_ingress.ing_product_i_s3
            && g_copy[0].u_ingress.ing_product_q_s3 == g_copy[1].u_ingress.ing_product_q_s3
            && g_copy[0].u_ingress.ing_gain_s3 == g_copy[1].u_ingress.ing_gain_s3
            && g_copy[0].u_ingress.ing_ref_s3 == g_copy[1].u_ingress.ing_ref_s3
            && g_copy[0].u_ingress.ing_rate_s3 == g_copy[1].u_ingress.ing_rate_s3);
      end
      if (at_s4[0]) begin
        pzl_formal_iso_ing_s4_state: assert (
            g_copy[0].u_ingress.ing_first_s4 == g_copy[1].u_ingress.ing_first_s4
            && g_copy[0].u_ingress.ing_apply_s4 == g_copy[1].u_ingress.ing_apply_s4
            && g_copy[0].u_ingress.ing_update_s4 == g_copy[1].u_ingress.ing_update_s4
            && g_copy[0].u_ingress.ing_count_s4 == g_copy[1].u_ingress.ing_count_s4
            && g_copy[0].u_ingress.ing_i_s4 == g_copy[1].u_ingress.ing_i_s4
            && g_copy[0].u_ingress.ing_q_s4 == g_copy[1].u_ingress.ing_q_s4
            && g_copy[0].u_ingress.ing_gain_s4 == g_copy[1].u_ingress.ing_gain_s4
            && g_copy[0].u_ingress.ing_ref_s4 == g_copy[1].u_ingress.ing_ref_s4
            && g_copy[0].u_ingress.ing_rate_s4 == g_copy[1].u_ingress.ing_rate_s4);
      end
      if (at_s5[0]) begin
        pzl_formal_iso_ing_s5_state: assert (
            g_copy[0].u_ingress.ing_update_s5 == g_copy[1].u_ingress.ing_update_s5
            && g_copy[0].u_ingress.ing_mag_i_s5 == g_copy[1].u_ingress.ing_mag_i_s5
            && g_copy[0].u_ingress.ing_mag_q_s5 == g_copy[1].u_ingress.ing_mag_q_s5
            && g_copy[0].u_ingress.ing_gain_s5 == g_copy[1].u_ingress.ing_gain_s5
            && g_copy[0].u_ingress.ing_ref_s5 == g_copy[1].u_ingress.ing_ref_s5
            && g_copy[0].u_ingress.ing_rate_s5 == g_copy[1].u_ingress.ing_rate_s5);
      end
      if (at_s6[0]) begin
        pzl_formal_iso_ing_s6_state: assert (
            g_copy[0].u_ingress.ing_update_s6 == g_copy[1].u_ingress.ing_update_s6
            && g_copy[0].u_ingress.ing_error_s6 == g_copy[1].u_ingress.ing_error_s6
            && g_copy[0].u_ingress.ing_gain_s6 == g_copy[1].u_ingress.ing_gain_s6
            && g_copy[0].u_ingress.ing_rate_s6 == g_copy[1].u_ingress.ing_rate_s6);
      end
      if (at_s7[0]) begin
        pzl_formal_iso_ing_s7_state: assert (
            g_copy[0].u_ingress.ing_update_s7 == g_copy[1].u_ingress.ing_update_s7
            && g_copy[0].u_ingress.ing_step_s7 == g_copy[1].u_ingress.ing_step_s7
            && g_copy[0].u_ingress.ing_gain_s7 == g_copy[1].u_ingress.ing_gain_s7);
      end
    end
  end
`endif

`ifdef COVER
  // a later token of a that is not its first, after the copies differed on another carrier
  reg differed = 1'b0;

  always @(posedge clk) begin
    if (checking && token[0] && !token[1] && token_slot[0] != carrier) differed <= 1'b1;
  end

  always @* begin
    if (checking) begin
      pzl_formal_cover_iso_ing_token: cover (differed && token_shared[0] && !token_first[0]);
    end
  end
`endif

endmodule
