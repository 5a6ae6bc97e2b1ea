`define PZL_ISO_SAME(path) (g_copy[0].u_itp.path == g_copy[1].u_itp.path)

module pzl_formal_iso_interp (
    input wire [  2:0] carrier_b_in,
    input wire [  1:0] token_valid,
    input wire [  1:0] token_is_a,
    input wire [  1:0] token_first,
    input wire [ 15:0] token_count,
    input wire [ 63:0] token_data,
    input wire [ 15:0] shadow_enable,
    input wire [511:0] shadow_step,
    input wire [ 15:0] mark_pending,
    input wire [ 15:0] direct_apply,
    input wire [  1:0] corr_valid,
    input wire [  5:0] corr_slot,
    input wire [ 63:0] corr_value,
    input wire [ 15:0] corr_target
);

  localparam NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  localparam SLOT_W = 3;
  localparam COPIES = 2;
  localparam SPACING = NUM_CARRIERS;
  localparam LAST = PZL_ITP_LAT;
  localparam TOKEN_W = 3 + SLOT_W + PZL_SCNT_W;
  localparam TOKEN_SLOT_LSB = PZL_SCNT_W;
  localparam ACTIVE_W = PZL_STEP_W + 1;
  localparam HIST_W = PZL_ITP_HIST_W;
  localparam ENTRY_W = PZL_ITP_ENTRY_W;
  localparam [5:0] SINCE_MAX = 6'd63;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // Carrier A is fixed, which keeps the induction short. Carrier B is any other carrier, chosen
  // once, so every distance between the two slots is covered.
  localparam [SLOT_W-1:0] CARRIER_A = 3'd2;

  reg              started = 1'b0;
  reg [SLOT_W-1:0] carrier_b_q;
  wire [SLOT_W-1:0] carrier_a = CARRIER_A;
  wire [SLOT_W-1:0] carrier_b = started ? carrier_b_q : carrier_b_in;

  always @(posedge clk) begin
    started     <= 1'b1;
    carrier_b_q <= carrier_b;
  end

  always @* assume (carrier_a != carrier_b);

  // per-copy views, compared below
  wire                    a_pre       [COPIES];
  wire                    a_token     [COPIES];
  wire [            40:0] a_token_word[COPIES];
  wire [PZL_STEP_W:0]     a_shadow    [COPIES];
  wire                    a_mark      [COPIES];
  wire                    a_apply     [COPIES];
  wire                    a_corr      [COPIES];
  wire [            39:0] a_corr_word [COPIES];
  wire                    a_owed      [COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    // inputs registered so that they change at clock edges only, the token
    // twice because its announcement comes one cycle ahead
    reg                             mf_pre_valid = 1'b0;
    reg  [              SLOT_W-1:0] mf_pre_slot;
    reg                             mf_valid = 1'b0;
    reg  [              SLOT_W-1:0] mf_slot;
    reg                             mf_first;
    reg  [          PZL_SCNT_W-1:0] mf_scnt;
    reg  [                    31:0] mf_data;
    reg  [   32*NUM_CARRIERS-1:0]   ctx_shadow_cfg;
    reg  [PZL_STEP_W*NUM_CARRIERS-1:0] ctx_shadow_step;
    reg  [      NUM_CARRIERS-1:0]   ctx_mark_pending;
    reg  [      NUM_CARRIERS-1:0]   ctx_direct_apply;
    reg                             ted_corr_valid;
    reg  [              SLOT_W-1:0] ted_corr_slot;
    reg  [          PZL_STEP_W-1:0] ted_corr_value;
    reg  [          PZL_SCNT_W-1:0] ted_corr_target;

    always @(posedge clk) begin
      mf_pre_valid     <= token_valid[k] && rst_n;
      mf_pre_slot      <= token_is_a[k] ? carrier_a : carrier_b;
      mf_valid         <= mf_pre_valid;
      mf_slot          <= mf_pre_slot;
      mf_first         <= token_first[k];
      mf_scnt          <= token_count[8*k+:8];
      mf_data          <= token_data[32*k+:32];
      ted_corr_valid   <= corr_valid[k];
      ted_corr_slot    <= corr_slot[3*k+:3];
      ted_corr_value   <= corr_value[32*k+:32];
      ted_corr_target  <= corr_target[8*k+:8];
      ctx_mark_pending <= mark_pending[8*k+:8];
      ctx_direct_apply <= direct_apply[8*k+:8];
      ctx_shadow_step  <= shadow_step[256*k+:256];
    end

    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_cfg
      always @(posedge clk) ctx_shadow_cfg[32*c+:32] <= {31'd0, shadow_enable[8*k+c]};
    end

    wire              itp_pre_valid;
    wire [SLOT_W-1:0] itp_pre_slot;
    wire              itp_valid;
    wire [SLOT_W-1:0] itp_slot;
    wire              itp_first;
    wire              itp_apply;
    wire              itp_ontime;
    wire [PZL_SCNT_W-1:0] itp_scnt;
    wire [PZL_DATA_W-1:0] itp_i;
    wire [PZL_DATA_W-1:0] itp_q;
    wire              itp_mark_valid;
    wire [SLOT_W-1:0] itp_mark_slot;
    wire [PZL_SCNT_W-1:0] itp_mark_target;
    wire              itp_applied_valid;
    wire [SLOT_W-1:0] itp_applied_slot;

    pzl_interp #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_itp (
        .clk              (clk),
        .rst_n            (rst_n),
        .mf_pre_valid     (mf_pre_valid),
        .mf_pre_slot      (mf_pre_slot),
        .mf_valid         (mf_valid),
        .mf_slot          (mf_slot),
        .mf_first         (mf_first),
        .mf_scnt          (mf_scnt),
        .mf_i             (mf_data[15:0]),
        .mf_q             (mf_data[31:16]),
        .ctx_shadow_cfg   (ctx_shadow_cfg),
        .ctx_shadow_step  (ctx_shadow_step),
        .ctx_mark_pending (ctx_mark_pending),
        .ctx_direct_apply (ctx_direct_apply),
        .ted_corr_valid   (ted_corr_valid),
        .ted_corr_slot    (ted_corr_slot),
        .ted_corr_value   (ted_corr_value),
        .ted_corr_target  (ted_corr_target),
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
        .itp_mark_valid   (itp_mark_valid),
        .itp_mark_slot    (itp_mark_slot),
        .itp_mark_target  (itp_mark_target),
        .itp_applied_valid(itp_applied_valid),
        .itp_applied_slot (itp_applied_slot)
    );

    // per-carrier words, picked by carrier A below
    wire [PZL_STEP_W:0] shadows[NUM_CARRIERS];
    wire [PZL_ITP_CTX_W-1:0] context_rows[NUM_CARRIERS];
    wire [ACTIVE_W-1:0] active_rows[NUM_CARRIERS];
    wire [4*ENTRY_W-1:0] queue_row_sets[NUM_CARRIERS];

    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_rows
      assign shadows[c] = {ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT], ctx_shadow_step[PZL_STEP_W*c+:PZL_STEP_W]};
      assign context_rows[c] = u_itp.u_context.g_flops.g_row[c].row_q;
      assign active_rows[c] = u_itp.u_active.g_flops.g_row[c].row_q;
      assign queue_row_sets[c] = {
        u_itp.u_queue.u_entries.g_flops.g_row[4*c+3].row_q, u_itp.u_queue.u_entries.g_flops.g_row[4*c+2].row_q,
        u_itp.u_queue.u_entries.g_flops.g_row[4*c+1].row_q, u_itp.u_queue.u_entries.g_flops.g_row[4*c].row_q
      };
    end

    // stimulus seen by carrier A
    assign a_pre[k] = mf_pre_valid && mf_pre_slot == carrier_a;
    assign a_token[k] = mf_valid && mf_slot == carrier_a;
    assign a_token_word[k] = {mf_first, mf_scnt, mf_data};
    assign a_shadow[k] = shadows[carrier_a];
    assign a_mark[k] = ctx_mark_pending[carrier_a];
    assign a_apply[k] = ctx_direct_apply[carrier_a];
    assign a_corr[k] = ted_corr_valid && ted_corr_slot == carrier_a;
    assign a_corr_word[k] = {ted_corr_target, ted_corr_value};
    assign a_owed[k] = u_itp.load_owed[carrier_a];

    // token spacing of every carrier, as pzl_formal_mf_token_spacing proves at the filter output
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_spacing
      reg [5:0] since = SINCE_MAX;
      wire announced = mf_pre_valid && mf_pre_slot == SLOT_W'(c);

      always @(posedge clk) begin
        if (mf_valid && mf_slot == SLOT_W'(c)) since <= 6'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;
      end

      always @* begin
        if (checking && announced) assume (since >= 6'(SPACING - 1) && !(mf_valid && mf_slot == SLOT_W'(c)));
      end
    end

    // carrier A's output tokens
    wire out_a = itp_valid && itp_slot == carrier_a;
    wire out_pre_a = itp_pre_valid && itp_pre_slot == carrier_a;
    wire [3+PZL_SCNT_W+2*PZL_DATA_W-1:0] out_word = {itp_first, itp_apply, itp_ontime, itp_scnt, itp_i, itp_q};
    wire mark_a = itp_mark_valid && itp_mark_slot == carrier_a;
    wire applied_a = itp_applied_valid && itp_applied_slot == carrier_a;

    // carrier A in each stage and the stage's registers
    wire in_s0 = a_token[k];
    wire in_s1 = u_itp.valid_s1 && u_itp.slot_s1 == carrier_a;
    wire in_s2 = u_itp.valid_s2 && u_itp.slot_s2 == carrier_a;
    wire in_s3 = u_itp.valid_s3 && u_itp.slot_s3 == carrier_a;
    wire in_s4 = u_itp.valid_s4 && u_itp.slot_s4 == carrier_a;
    wire strobe_a_s1 = u_itp.strobe_s1 && u_itp.token_s1[TOKEN_SLOT_LSB+:SLOT_W] == carrier_a;

    wire [PZL_ITP_CTX_W-1:0] context_s0 = u_itp.context_s0;
    wire [ACTIVE_W-1:0] active_s0 = a_owed[k] ? a_shadow[k] : u_itp.active_s0;
    wire [3*PZL_STEP_W+TOKEN_W+PZL_SCNT_W+6*PZL_DATA_W+3:0] word_s1 = {
      u_itp.strobe_s1, u_itp.first_s1, u_itp.scnt_s1, u_itp.time_s1, u_itp.step_s1,
      u_itp.corr_state_s1, u_itp.ontime_next_s1, u_itp.first_next_s1, u_itp.token_s1,
      u_itp.sample_b_i_s1, u_itp.sample_c_i_s1, u_itp.sample_d_i_s1,
      u_itp.sample_b_q_s1, u_itp.sample_c_q_s1, u_itp.sample_d_q_s1
    };
    wire [2*PZL_DATA_W-1:0] sample_a_s1 = {u_itp.sample_a_i_s1, u_itp.sample_a_q_s1};
    wire [PZL_STEP_W:0] queue_s1 = {u_itp.queue_hit_s1, u_itp.corr_s1};
    wire [3*PZL_STEP_W+2+2*HIST_W-1:0] word_s2 = {
      u_itp.time_s2, u_itp.step_s2, u_itp.corr_s2, u_itp.flags_s2, u_itp.hist_s2
    };
    wire [2*PZL_STEP_W+2*PZL_ITP_HALF_W+1+2+2*HIST_W-1:0] word_s3 = {
      u_itp.time_s3, u_itp.sum_low_s3, u_itp.step_high_s3, u_itp.corr_s3, u_itp.flags_s3, u_itp.hist_s3
    };
    wire [3*PZL_STEP_W+2+2*HIST_W-1:0] word_s4 = {
      u_itp.time_s4, u_itp.width_s4, u_itp.corr_s4, u_itp.flags_s4, u_itp.hist_s4
    };

    wire [LAST:2] strobe_a;
    wire [TOKEN_W-1:0] token_word[2:LAST];

    for (genvar stage = 2; stage <= LAST; stage++) begin : g_stage
      assign strobe_a[stage] = u_itp.strobe_pipe[stage]
                               && u_itp.token_pipe[stage][TOKEN_SLOT_LSB+:SLOT_W] == carrier_a;
      assign token_word[stage] = u_itp.token_pipe[stage];
    end

    // carrier A's rows
    wire [PZL_ITP_CTX_W-1:0] context_row = context_rows[carrier_a];
    wire [ACTIVE_W-1:0] active_row = a_owed[k] ? a_shadow[k] : active_rows[carrier_a];
    wire [4*ENTRY_W-1:0] queue_rows = queue_row_sets[carrier_a];
    wire [2*PZL_ITP_COUNT_W-1:0] queue_pointers = {
      u_itp.u_queue.queue_head[carrier_a], u_itp.u_queue.queue_tail[carrier_a]
    };
    wire push_a = u_itp.u_queue.push_valid && u_itp.u_queue.push_slot == carrier_a;
    wire [ENTRY_W-1:0] push_word = u_itp.u_queue.push_entry;
    wire marked = u_itp.nco_marked[carrier_a];

    // Farrow rail inputs, the four samples at s1 and mu at s2
    wire [4*PZL_DATA_W-1:0] rail_i_s1 = {
      u_itp.sample_a_i_s1, u_itp.sample_b_i_s1, u_itp.sample_c_i_s1, u_itp.sample_d_i_s1
    };
    wire [4*PZL_DATA_W-1:0] rail_q_s1 = {
      u_itp.sample_a_q_s1, u_itp.sample_b_q_s1, u_itp.sample_c_q_s1, u_itp.sample_d_q_s1
    };
    wire [PZL_ITP_FMU_W-1:0] mu_s2 = u_itp.mu_s2;
    wire strobe_s1 = u_itp.strobe_s1;
    wire strobe_s2 = u_itp.strobe_pipe[2];
    wire [PZL_DATA_W-1:0] rail_i_s10 = u_itp.interp_i_s10;
    wire [PZL_DATA_W-1:0] rail_q_s10 = u_itp.interp_q_s10;
  end

  // carrier A's inputs are equal in both copies, in reset too
  always @* begin
    assume (a_pre[0] == a_pre[1]);
    if (a_token[0]) assume (a_token_word[0] == a_token_word[1]);
    assume (a_shadow[0] == a_shadow[1]);
    assume (a_mark[0] == a_mark[1]);
    assume (a_apply[0] == a_apply[1]);
    assume (a_corr[0] == a_corr[1]);
    if (a_corr[0]) assume (a_corr_word[0] == a_corr_word[1]);
  end

  // The shadow lock keeps carrier A's shadows still while its commit is pending, which covers
  // the row load owed after a direct apply. The two copies may load at different cycles.
  reg              owed_before = 1'b0;
  reg [PZL_STEP_W:0] shadow_before;

  always @(posedge clk) begin
    owed_before   <= a_owed[0] || a_owed[1];
    shadow_before <= a_shadow[0];
  end

  always @* begin
    if (checking && owed_before) assume (a_shadow[0] == shadow_before);
  end

  // both copies start from one power-up state, including carrier A's rows without reset
  always @* begin
    if (!rst_n) begin
      assume (g_copy[0].context_row == g_copy[1].context_row);
      assume (g_copy[0].active_rows[carrier_a] == g_copy[1].active_rows[carrier_a]);
      assume (g_copy[0].queue_rows == g_copy[1].queue_rows);
    end
  end

  // Farrow rails cut in both copies: equal outputs for inputs that were equal the rail's
  // latency earlier, tracked as one equality bit per stage
  reg [LAST:2] rail_i_same = '0;
  reg [LAST:2] rail_q_same = '0;
  wire both_strobe_s1 = g_copy[0].strobe_s1 && g_copy[1].strobe_s1;
  wire mu_same_s2 = g_copy[0].mu_s2 == g_copy[1].mu_s2;

  always @(posedge clk) begin
    rail_i_same[2] <= both_strobe_s1 && g_copy[0].rail_i_s1 == g_copy[1].rail_i_s1;
    rail_q_same[2] <= both_strobe_s1 && g_copy[0].rail_q_s1 == g_copy[1].rail_q_s1;
    rail_i_same[3] <= rail_i_same[2] && mu_same_s2;
    rail_q_same[3] <= rail_q_same[2] && mu_same_s2;
    rail_i_same[LAST:4] <= rail_i_same[LAST-1:3];
    rail_q_same[LAST:4] <= rail_q_same[LAST-1:3];
  end

  always @* begin
    if (rail_i_same[LAST]) assume (g_copy[0].rail_i_s10 == g_copy[1].rail_i_s10);
    if (rail_q_same[LAST]) assume (g_copy[0].rail_q_s10 == g_copy[1].rail_q_s10);
  end

  // NCO arithmetic cut in both copies, equal outputs for equal inputs in the same cycle
  always @* begin
    if (`PZL_ISO_SAME(time_s1)) assume (`PZL_ISO_SAME(mu_round_s1));
    if (`PZL_ISO_SAME(step_s2[PZL_ITP_HALF_W-1:0]) && `PZL_ISO_SAME(corr_s2[PZL_ITP_HALF_W-1:0]))
      assume (`PZL_ISO_SAME(sum_low_s2));
    if (`PZL_ISO_SAME(sum_low_s3) && `PZL_ISO_SAME(step_high_s3) && `PZL_ISO_SAME(corr_s3[PZL_STEP_W-1:PZL_ITP_HALF_W]))
      assume (`PZL_ISO_SAME(width_s3));
    if (`PZL_ISO_SAME(time_s4) && `PZL_ISO_SAME(width_s4)) assume (`PZL_ISO_SAME(time_next_s4));
  end

  // isolation of carrier A's outputs
  wire token_same = g_copy[0].out_a == g_copy[1].out_a
                    && (!g_copy[0].out_a || g_copy[0].out_word == g_copy[1].out_word);
  wire pre_same = g_copy[0].out_pre_a == g_copy[1].out_pre_a;
  wire mark_same = g_copy[0].mark_a == g_copy[1].mark_a
                   && (!g_copy[0].mark_a || g_copy[0].itp_mark_target == g_copy[1].itp_mark_target)
                   && g_copy[0].applied_a == g_copy[1].applied_a;

  // carrier A's state is equal in both copies
  wire input_same = a_token[0] == a_token[1];
  wire s0_same = !a_token[0] || (g_copy[0].context_s0 == g_copy[1].context_s0
                                 && g_copy[0].active_s0 == g_copy[1].active_s0);
  wire s1_same = g_copy[0].in_s1 == g_copy[1].in_s1
                 && (!g_copy[0].in_s1 || (g_copy[0].word_s1 == g_copy[1].word_s1
                                          && g_copy[0].queue_s1 == g_copy[1].queue_s1))
                 && g_copy[0].strobe_a_s1 == g_copy[1].strobe_a_s1
                 && (!g_copy[0].strobe_a_s1 || (g_copy[0].in_s1 && g_copy[0].sample_a_s1 == g_copy[1].sample_a_s1));
  wire s2_same = g_copy[0].in_s2 == g_copy[1].in_s2
                 && (!g_copy[0].in_s2 || g_copy[0].word_s2 == g_copy[1].word_s2);
  wire s3_same = g_copy[0].in_s3 == g_copy[1].in_s3
                 && (!g_copy[0].in_s3 || g_copy[0].word_s3 == g_copy[1].word_s3);
  wire s4_same = g_copy[0].in_s4 == g_copy[1].in_s4
                 && (!g_copy[0].in_s4 || g_copy[0].word_s4 == g_copy[1].word_s4);

  wire [LAST:2] strobe_same;

  for (genvar stage = 2; stage <= LAST; stage++) begin : g_strobe
    wire rail_same = stage == 2 ? rail_i_same[2] && rail_q_same[2] && mu_same_s2
                                : rail_i_same[stage] && rail_q_same[stage];

    assign strobe_same[stage] = g_copy[0].strobe_a[stage] == g_copy[1].strobe_a[stage]
                                && (!g_copy[0].strobe_a[stage]
                                    || (g_copy[0].token_word[stage] == g_copy[1].token_word[stage] && rail_same));
  end

  wire rows_same = g_copy[0].context_row == g_copy[1].context_row
                   && g_copy[0].active_row == g_copy[1].active_row
                   && g_copy[0].queue_rows == g_copy[1].queue_rows
                   && g_copy[0].queue_pointers == g_copy[1].queue_pointers
                   && g_copy[0].marked == g_copy[1].marked;
  wire push_same = g_copy[0].push_a == g_copy[1].push_a
                   && (!g_copy[0].push_a || g_copy[0].push_word == g_copy[1].push_word);

  // checked in the reset cycle too, so that an induction never starts inside a reset
  wire reset_quiet = rst_n || !(g_copy[0].mf_pre_valid || g_copy[0].mf_valid
                                || g_copy[1].mf_pre_valid || g_copy[1].mf_valid);

  always @* begin
    pzl_formal_isoitp_token: assert (token_same);
    pzl_formal_isoitp_pre: assert (pre_same);
    pzl_formal_isoitp_mark: assert (mark_same);
`ifndef SPEC_ONLY
    pzl_formal_isoitp_reset_state: assert (reset_quiet);
    pzl_formal_isoitp_stage_state: assert (input_same && s0_same && s1_same && s2_same && s3_same && s4_same);
    pzl_formal_isoitp_strobe_state: assert (strobe_same == '1);
    pzl_formal_isoitp_row_state: assert (rows_same && push_same);
`endif
  end

`ifdef COVER
  // carrier A's interpolant leaves while the copies disagree on carrier B
  wire b_differs = g_copy[0].itp_valid != g_copy[1].itp_valid || g_copy[0].mf_valid != g_copy[1].mf_valid;

  always @* begin
    if (checking) begin
      pzl_formal_cover_isoitp_token: cover (g_copy[0].out_a && g_copy[0].itp_ontime && b_differs);
      pzl_formal_cover_isoitp_owed: cover (a_owed[0] != a_owed[1] && a_token[0]);
    end
  end
`endif

endmodule

`undef PZL_ISO_SAME
