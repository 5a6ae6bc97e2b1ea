module pzl_ted_lock (
    clk,
    rst_n,
    ctx_direct_apply,
    valid_s1,
    slot_s1,
    start_s1,
    apply_s1,
    i_s1,
    q_s1,
    mid_i_s1,
    mid_q_s1,
    lock_on_s1,
    lock_off_s1,
    lock_avg_s1,
    hop_enable_s1,
    ted_pre_valid,
    ted_pre_slot,
    ted_valid,
    ted_slot,
    ted_first,
    ted_apply,
    ted_i,
    ted_q,
    ted_tlock,
    ted_lock,
    hop_s10
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SQUARE_W = 2 * PZL_DATA_W;
  localparam TOKEN_W = 2 + SLOT_W + 2 * PZL_DATA_W;
  localparam TOKEN_STAGES = 9;
  localparam MEAN_W = PZL_TED_VP_W + 1;
  localparam DEV_DIFF_W = MEAN_W + 1;
  localparam [PZL_TED_AGE_W-1:0] AGE_MAX = {PZL_TED_AGE_W{1'b1}};
  localparam [NUM_CARRIERS-1:0] ONE_HOT_BASE = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire [NUM_CARRIERS-1:0] ctx_direct_apply;

  input wire valid_s1;
  input wire [SLOT_W-1:0] slot_s1;
  input wire start_s1;
  input wire apply_s1;
  input wire signed [PZL_DATA_W-1:0] i_s1;
  input wire signed [PZL_DATA_W-1:0] q_s1;
  input wire signed [PZL_DATA_W-1:0] mid_i_s1;
  input wire signed [PZL_DATA_W-1:0] mid_q_s1;
  input wire [PZL_TED_THR_W-1:0] lock_on_s1;
  input wire [PZL_TED_THR_W-1:0] lock_off_s1;
  input wire [PZL_TED_AVG_W-1:0] lock_avg_s1;
  input wire hop_enable_s1;

  output wire ted_pre_valid;
  output wire [SLOT_W-1:0] ted_pre_slot;
  output wire ted_valid;
  output wire [SLOT_W-1:0] ted_slot;
  output wire ted_first;
  output wire ted_apply;
  output wire signed [PZL_DATA_W-1:0] ted_i;
  output wire signed [PZL_DATA_W-1:0] ted_q;
  output wire ted_tlock;
  output reg [NUM_CARRIERS-1:0] ted_lock;
  output wire hop_s10;

  genvar stage;

  // symbol token delay
  reg [TOKEN_STAGES-1:0] token_valid;
  wire [TOKEN_W-1:0] token_data[0:TOKEN_STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= {TOKEN_STAGES{1'b0}};
    end else begin
      token_valid <= {token_valid[TOKEN_STAGES-2:0], valid_s1};
    end
  end

  // stage clocks, index k opens for the token that enters stage k + 2
  wire [TOKEN_STAGES:0] stage_load = {token_valid, valid_s1};
  wire [TOKEN_STAGES:0] stage_clk;

  generate
    for (stage = 0; stage <= TOKEN_STAGES; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_gate (
          .clk        (clk),
          .enable     (stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  generate
    for (stage = 0; stage < TOKEN_STAGES; stage = stage + 1) begin : g_token
      wire [TOKEN_W-1:0] data_in;
      reg  [TOKEN_W-1:0] data_q;

      if (stage == 0) begin : g_entry
        assign data_in = {start_s1, apply_s1, slot_s1, i_s1, q_s1};
      end else begin : g_chain
        assign data_in = token_data[stage-1];
      end

      always @(posedge stage_clk[stage]) begin
        data_q <= data_in;
      end

      assign token_data[stage] = data_q;
    end
  endgenerate

  // token fields by stage, index k holds stage k + 2
  wire [SLOT_W-1:0] slot_s3 = token_data[1][2*PZL_DATA_W+:SLOT_W];
  wire start_s4 = token_data[2][TOKEN_W-1];
  wire [SLOT_W-1:0] slot_s7 = token_data[5][2*PZL_DATA_W+:SLOT_W];
  wire start_s7 = token_data[5][TOKEN_W-1];
  wire valid_s3 = token_valid[1];
  wire valid_s7 = token_valid[5];
  wire valid_s10 = token_valid[8];
  wire [TOKEN_W-1:0] token_s10 = token_data[8];
  wire start_s10 = token_s10[TOKEN_W-1];
  wire apply_s10 = token_s10[TOKEN_W-2];
  wire [SLOT_W-1:0] slot_s10 = token_s10[2*PZL_DATA_W+:SLOT_W];

  // squares
  reg [SQUARE_W-1:0] square_i_s2;
  reg [SQUARE_W-1:0] square_q_s2;
  reg [SQUARE_W-1:0] mid_square_i_s2;
  reg [SQUARE_W-1:0] mid_square_q_s2;
  reg [PZL_TED_THR_W-1:0] lock_on_s2;
  reg [PZL_TED_THR_W-1:0] lock_off_s2;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s2;
  reg hop_enable_s2;

  always @(posedge stage_clk[0]) begin
    square_i_s2     <= i_s1 * i_s1;
    square_q_s2     <= q_s1 * q_s1;
    mid_square_i_s2 <= mid_i_s1 * mid_i_s1;
    mid_square_q_s2 <= mid_q_s1 * mid_q_s1;
    lock_on_s2      <= lock_on_s1;
    lock_off_s2     <= lock_off_s1;
    lock_avg_s2     <= lock_avg_s1;
    hop_enable_s2   <= hop_enable_s1;
  end

  // power
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_TED_POWER_W-1:0] power_s2 = square_i_s2 + square_q_s2;
  wire [PZL_TED_POWER_W-1:0] mid_power_s2 = mid_square_i_s2 + mid_square_q_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PZL_TED_VP_W-1:0] power_s3;
  reg [PZL_TED_VP_W-1:0] mid_power_s3;
  reg [PZL_TED_THR_W-1:0] lock_on_s3;
  reg [PZL_TED_THR_W-1:0] lock_off_s3;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s3;
  reg hop_enable_s3;

  always @(posedge stage_clk[1]) begin
    power_s3     <= power_s2[PZL_TED_POWER_W-1:PZL_TED_POWER_SHIFT];
    mid_power_s3 <= mid_power_s2[PZL_TED_POWER_W-1:PZL_TED_POWER_SHIFT];
    lock_on_s3   <= lock_on_s2;
    lock_off_s3  <= lock_off_s2;
    lock_avg_s3  <= lock_avg_s2;
    hop_enable_s3 <= hop_enable_s2;
  end

  // detector input
  reg [PZL_TED_VP_W-1:0] vp_s4;
  reg [PZL_TED_VP_W-1:0] vm_s4;
  reg [PZL_TED_THR_W-1:0] lock_on_s4;
  reg [PZL_TED_THR_W-1:0] lock_off_s4;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s4;
  reg hop_enable_s4;

  always @(posedge stage_clk[2]) begin
    vp_s4       <= power_s3;
    vm_s4       <= mid_power_s3;
    lock_on_s4  <= lock_on_s3;
    lock_off_s4 <= lock_off_s3;
    lock_avg_s4 <= lock_avg_s3;
    hop_enable_s4 <= hop_enable_s3;
  end

  // accumulators, read at s3 and written at s7
  wire [PZL_TED_LOCK_WORD_W-1:0] word_read_s4;
  wire [PZL_TED_LOCK_WORD_W-1:0] word_write_s7;

  pzl_ram_1r1w #(
      .WIDTH(PZL_TED_LOCK_WORD_W),
      .DEPTH(NUM_CARRIERS)
  ) u_lock_ram (
      .clk    (clk),
      .rd_en  (valid_s3),
      .rd_addr(slot_s3),
      .rd_data(word_read_s4),
      .wr_en  (valid_s7),
      .wr_addr(slot_s7),
      .wr_data(word_write_s7)
  );

  wire [PZL_TED_LOCK_WORD_W-1:0] word_s4 = start_s4 ? {PZL_TED_LOCK_WORD_W{1'b0}} : word_read_s4;
  wire [PZL_TED_SP_W-1:0] sp_s4;
  wire [PZL_TED_SA_W-1:0] sa_s4;
  wire [PZL_TED_AGE_W-1:0] age_s4;
  wire [PZL_TED_HREF_W-1:0] href_s4;
  wire [PZL_TED_HSUM_W-1:0] hsum_s4;
  wire signed [PZL_TED_HDIF_W-1:0] hdif_s4;
  wire [PZL_TED_HPOS_W-1:0] hpos_s4;
  wire [PZL_TED_HOP_W-1:0] hop_left_s4;

  assign {sp_s4, sa_s4, age_s4, href_s4, hsum_s4, hdif_s4, hpos_s4, hop_left_s4} = word_s4;

  // leak terms, the power leak is also the mean power before this symbol
  localparam [MEAN_W-1:0] MEAN_MAX = {MEAN_W{1'b1}};

  wire [PZL_TED_SP_W-1:0] sp_leak_s4 = sp_s4 >> lock_avg_s4;
  wire mean_high_s4 = |sp_leak_s4[PZL_TED_SP_W-1:MEAN_W];

  reg [PZL_TED_SP_W-1:0] sp_s5;
  reg [PZL_TED_SA_W-1:0] sa_s5;
  reg [PZL_TED_SP_W-1:0] sp_leak_s5;
  reg [PZL_TED_SA_W-1:0] sa_leak_s5;
  reg [MEAN_W-1:0] mean_s5;
  reg [PZL_TED_AGE_W-1:0] age_s5;
  reg [PZL_TED_VP_W-1:0] vp_s5;
  reg [PZL_TED_THR_W-1:0] lock_on_s5;
  reg [PZL_TED_THR_W-1:0] lock_off_s5;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s5;
  reg hop_enable_s5;

  always @(posedge stage_clk[3]) begin
    sp_s5       <= sp_s4;
    sa_s5       <= sa_s4;
    sp_leak_s5  <= sp_leak_s4;
    sa_leak_s5  <= sa_s4 >> lock_avg_s4;
    mean_s5     <= mean_high_s4 ? MEAN_MAX : sp_leak_s4[MEAN_W-1:0];
    age_s5      <= (age_s4 == AGE_MAX) ? AGE_MAX : age_s4 + 1'b1;
    vp_s5       <= vp_s4;
    lock_on_s5  <= lock_on_s4;
    lock_off_s5 <= lock_off_s4;
    lock_avg_s5 <= lock_avg_s4;
    hop_enable_s5 <= hop_enable_s4;
  end

  // leak and deviation from the mean, both differences formed at once
  localparam [PZL_TED_VP_W-1:0] DEV_MAX = {PZL_TED_VP_W{1'b1}};

  wire [DEV_DIFF_W-1:0] above_s5 = {2'b00, vp_s5} - {1'b0, mean_s5};
  wire [DEV_DIFF_W-1:0] below_s5 = {1'b0, mean_s5} - {2'b00, vp_s5};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEV_DIFF_W-1:0] distance_s5 = above_s5[DEV_DIFF_W-1] ? below_s5 : above_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire dev_high_s5 = |distance_s5[MEAN_W-1:PZL_TED_VP_W];

  reg [PZL_TED_SP_W-1:0] sp_kept_s6;
  reg [PZL_TED_SA_W-1:0] sa_kept_s6;
  reg [PZL_TED_AGE_W-1:0] age_s6;
  reg [PZL_TED_VP_W-1:0] vp_s6;
  reg [PZL_TED_VP_W-1:0] dev_s6;
  reg [PZL_TED_THR_W-1:0] lock_on_s6;
  reg [PZL_TED_THR_W-1:0] lock_off_s6;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s6;
  reg hop_enable_s6;

  always @(posedge stage_clk[4]) begin
    sp_kept_s6  <= sp_s5 - sp_leak_s5;
    sa_kept_s6  <= sa_s5 - sa_leak_s5;
    age_s6      <= age_s5;
    vp_s6       <= vp_s5;
    dev_s6      <= dev_high_s5 ? DEV_MAX : distance_s5[PZL_TED_VP_W-1:0];
    lock_on_s6  <= lock_on_s5;
    lock_off_s6 <= lock_off_s5;
    lock_avg_s6 <= lock_avg_s5;
    hop_enable_s6 <= hop_enable_s5;
  end

  // new sample
  reg [PZL_TED_SP_W-1:0] sp_s7;
  reg [PZL_TED_SA_W-1:0] sa_s7;
  reg [PZL_TED_AGE_W-1:0] age_s7;
  reg [PZL_TED_THR_W-1:0] lock_on_s7;
  reg [PZL_TED_THR_W-1:0] lock_off_s7;
  reg [PZL_TED_AVG_W-1:0] lock_avg_s7;
  reg hop_enable_s7;

  always @(posedge stage_clk[5]) begin
    sp_s7       <= sp_kept_s6 + {{(PZL_TED_SP_W - PZL_TED_VP_W) {1'b0}}, vp_s6};
    sa_s7       <= sa_kept_s6 + {{(PZL_TED_SA_W - PZL_TED_VP_W) {1'b0}}, dev_s6};
    age_s7      <= age_s6;
    lock_on_s7  <= lock_on_s6;
    lock_off_s7 <= lock_off_s6;
    lock_avg_s7 <= lock_avg_s6;
    hop_enable_s7 <= hop_enable_s6;
  end

  // hop windows, spread of on-time and mid power around the last window mean
  localparam DIST_W = PZL_TED_VP_W + 1;
  localparam MARGIN_W = PZL_TED_HREF_W + PZL_TED_HOP_MARGIN;
  localparam [PZL_TED_HOP_W-1:0] HOP_LAST = {PZL_TED_HOP_W{1'b1}};
  localparam [PZL_TED_HOP_W-1:0] HOP_ONE = 1;
  localparam [PZL_TED_HPOS_W-1:0] HPOS_ONE = 1;
  localparam [PZL_TED_HREF_W-1:0] HREF_FLOOR = PZL_TED_HOP_FLOOR;

  reg [PZL_TED_VP_W-1:0] vm_s5;
  reg [PZL_TED_HREF_W-1:0] href_s5;
  reg [PZL_TED_HSUM_W-1:0] hsum_s5;
  reg signed [PZL_TED_HDIF_W-1:0] hdif_s5;
  reg [PZL_TED_HPOS_W-1:0] hpos_s5;
  reg [PZL_TED_HOP_W-1:0] hop_left_s5;

  always @(posedge stage_clk[3]) begin
    vm_s5       <= vm_s4;
    href_s5     <= href_s4;
    hsum_s5     <= hsum_s4;
    hdif_s5     <= hdif_s4;
    hpos_s5     <= hpos_s4 + HPOS_ONE;
    hop_left_s5 <= hop_left_s4;
  end

  wire [DIST_W-1:0] on_above_s5 = {1'b0, vp_s5} - {1'b0, href_s5};
  wire [DIST_W-1:0] mid_above_s5 = {1'b0, vm_s5} - {1'b0, href_s5};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIST_W-1:0] on_dist_s5 = on_above_s5[DIST_W-1] ? -on_above_s5 : on_above_s5;
  wire [DIST_W-1:0] mid_dist_s5 = mid_above_s5[DIST_W-1] ? -mid_above_s5 : mid_above_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PZL_TED_VP_W-1:0] don_s6;
  reg [PZL_TED_VP_W-1:0] dmid_s6;
  reg [PZL_TED_HREF_W-1:0] href_s6;
  reg [PZL_TED_HSUM_W-1:0] hsum_s6;
  reg signed [PZL_TED_HDIF_W-1:0] hdif_s6;
  reg [PZL_TED_HPOS_W-1:0] hpos_s6;
  reg [PZL_TED_HOP_W-1:0] hop_left_s6;

  always @(posedge stage_clk[4]) begin
    don_s6      <= on_dist_s5[PZL_TED_VP_W-1:0];
    dmid_s6     <= mid_dist_s5[PZL_TED_VP_W-1:0];
    href_s6     <= href_s5;
    hsum_s6     <= hsum_s5 + {{(PZL_TED_HSUM_W - PZL_TED_VP_W) {1'b0}}, vp_s5};
    hdif_s6     <= hdif_s5;
    hpos_s6     <= hpos_s5;
    hop_left_s6 <= hop_left_s5;
  end

  wire signed [PZL_TED_HDIF_W-1:0] don_wide_s6 = {{(PZL_TED_HDIF_W - PZL_TED_VP_W) {1'b0}}, don_s6};
  wire signed [PZL_TED_HDIF_W-1:0] dmid_wide_s6 = {{(PZL_TED_HDIF_W - PZL_TED_VP_W) {1'b0}}, dmid_s6};

  reg [PZL_TED_HREF_W-1:0] href_s7;
  reg [PZL_TED_HSUM_W-1:0] hsum_s7;
  reg signed [PZL_TED_HDIF_W-1:0] hdif_s7;
  reg [PZL_TED_HPOS_W-1:0] hpos_s7;
  reg [PZL_TED_HOP_W-1:0] hop_left_s7;

  always @(posedge stage_clk[5]) begin
    href_s7     <= href_s6;
    hsum_s7     <= hsum_s6;
    hdif_s7     <= hdif_s6 + don_wide_s6 - dmid_wide_s6;
    hpos_s7     <= hpos_s6;
    hop_left_s7 <= hop_left_s6;
  end

  // hop decision at the window end, only while the carrier is out of lock
  wire window_end_s7 = hpos_s7 == {PZL_TED_HPOS_W{1'b0}};
  wire locked_before_s7 = ~start_s7 & ted_lock[slot_s7];
  wire signed [PZL_TED_HDIF_W-1:0] margin_s7 = $signed({{(PZL_TED_HDIF_W - MARGIN_W) {1'b0}}, href_s7, {PZL_TED_HOP_MARGIN{1'b0}}});
  wire hop_start_s7 = window_end_s7 & hop_enable_s7 & ~locked_before_s7 & (href_s7 >= HREF_FLOOR) & (hdif_s7 > margin_s7);
  wire hop_busy_s7 = hop_left_s7 != {PZL_TED_HOP_W{1'b0}};
  wire hop_s7 = hop_start_s7 | hop_busy_s7;

  wire [PZL_TED_HREF_W-1:0] href_next_s7 = window_end_s7 ? hsum_s7[PZL_TED_HSUM_W-1:PZL_TED_HPOS_W] : href_s7;
  wire [PZL_TED_HSUM_W-1:0] hsum_next_s7 = window_end_s7 ? {PZL_TED_HSUM_W{1'b0}} : hsum_s7;
  wire [PZL_TED_HDIF_W-1:0] hdif_next_s7 = window_end_s7 ? {PZL_TED_HDIF_W{1'b0}} : hdif_s7;
  wire [PZL_TED_HOP_W-1:0] hop_left_next_s7 = hop_start_s7 ? HOP_LAST : (hop_busy_s7 ? hop_left_s7 - HOP_ONE : hop_left_s7);

  assign word_write_s7 = {
    sp_s7, sa_s7, age_s7, href_next_s7, hsum_next_s7, hdif_next_s7, hpos_s7, hop_left_next_s7
  };

  // hop flag on to the token output stage
  reg hop_s8;
  reg hop_s9;
  reg hop_q_s10;

  always @(posedge stage_clk[6]) begin
    hop_s8 <= hop_s7;
  end

  always @(posedge stage_clk[7]) begin
    hop_s9 <= hop_s8;
  end

  always @(posedge stage_clk[8]) begin
    hop_q_s10 <= hop_s9;
  end

  assign hop_s10 = hop_q_s10;

  // thresholds scaled by the power
  localparam [PZL_TED_AGE_W-1:0] AGE_ONE = 1;

  wire [PZL_TED_AGE_W-1:0] warm_age_s7 = AGE_ONE << lock_avg_s7;

  // a carrier without signal has SA' = SP' = 0 and would pass the threshold test
  localparam POWER_FLOOR_SHIFT = 3;
  localparam [PZL_TED_AVG_W:0] FLOOR_SHIFT = POWER_FLOOR_SHIFT;

  wire [PZL_TED_SP_W-1:0] sp_above_floor_s7 = sp_s7 >> ({1'b0, lock_avg_s7} + FLOOR_SHIFT);

  // the thresholds are floored, so the low product bits are dropped at s9
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PZL_TED_THR_PROD_W-1:0] on_prod_s8;
  reg [PZL_TED_THR_PROD_W-1:0] off_prod_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PZL_TED_SA_W-1:0] sa_s8;
  reg warm_s8;
  reg powered_s8;

  always @(posedge stage_clk[6]) begin
    on_prod_s8  <= sp_s7 * lock_on_s7;
    off_prod_s8 <= sp_s7 * lock_off_s7;
    sa_s8       <= sa_s7;
    warm_s8     <= age_s7 >= warm_age_s7;
    powered_s8  <= sp_above_floor_s7 != {PZL_TED_SP_W{1'b0}};
  end

  // scaled thresholds
  reg [PZL_TED_THR_LIMIT_W-1:0] on_limit_s9;
  reg [PZL_TED_THR_LIMIT_W-1:0] off_limit_s9;
  reg [PZL_TED_SA_W-1:0] sa_s9;
  reg warm_s9;
  reg powered_s9;

  always @(posedge stage_clk[7]) begin
    on_limit_s9  <= on_prod_s8[PZL_TED_THR_PROD_W-1:PZL_TED_THR_FRAC];
    off_limit_s9 <= off_prod_s8[PZL_TED_THR_PROD_W-1:PZL_TED_THR_FRAC];
    sa_s9        <= sa_s8;
    warm_s9      <= warm_s8;
    powered_s9   <= powered_s8;
  end

  // comparisons, a small deviation means good timing

  reg rise_s10;
  reg fall_s10;

  always @(posedge stage_clk[8]) begin
    rise_s10 <= warm_s9 & powered_s9 & (sa_s9 <= on_limit_s9);
    fall_s10 <= !powered_s9 | (sa_s9 > off_limit_s9);
  end

  // lock state
  wire lock_old_s10 = ~start_s10 & ted_lock[slot_s10];
  wire lock_s10 = lock_old_s10 ? ~fall_s10 : rise_s10;
  wire [NUM_CARRIERS-1:0] slot_select_s10 = valid_s10 ? (ONE_HOT_BASE << slot_s10) : {NUM_CARRIERS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_lock <= {NUM_CARRIERS{1'b0}};
    end else begin
      ted_lock <= (ted_lock & ~ctx_direct_apply & ~slot_select_s10) | (lock_s10 ? slot_select_s10 : {NUM_CARRIERS{1'b0}});
    end
  end

  // symbol token
  reg valid_s11;
  reg [SLOT_W-1:0] slot_s11;
  reg first_s11;
  reg apply_s11;
  reg tlock_s11;
  reg signed [PZL_DATA_W-1:0] i_s11;
  reg signed [PZL_DATA_W-1:0] q_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
      slot_s11  <= {SLOT_W{1'b0}};
      first_s11 <= 1'b0;
      apply_s11 <= 1'b0;
      tlock_s11 <= 1'b0;
    end else begin
      valid_s11 <= valid_s10;
      slot_s11  <= slot_s10;
      first_s11 <= valid_s10 & start_s10;
      apply_s11 <= valid_s10 & apply_s10;
      tlock_s11 <= lock_s10;
    end
  end

  always @(posedge stage_clk[9]) begin
    i_s11 <= token_s10[2*PZL_DATA_W-1:PZL_DATA_W];
    q_s11 <= token_s10[PZL_DATA_W-1:0];
  end

  // next cycle's token, for the read one cycle ahead in pzl_cpr
  assign ted_pre_valid = valid_s10;
  assign ted_pre_slot  = slot_s10;

  assign ted_valid = valid_s11;
  assign ted_slot  = slot_s11;
  assign ted_first = first_s11;
  assign ted_apply = apply_s11;
  assign ted_i     = i_s11;
  assign ted_q     = q_s11;
  assign ted_tlock = tlock_s11;

endmodule
