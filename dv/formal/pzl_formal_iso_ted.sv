`define PZL_ISO_SAME(path) (g_copy[0].u_ted.path == g_copy[1].u_ted.path)

module pzl_formal_iso_ted (
    input wire [   2:0] carrier_b_in,
    input wire [   1:0] token_valid,
    input wire [   1:0] token_is_a,
    input wire [   5:0] token_flags,
    input wire [  15:0] token_count,
    input wire [  63:0] token_data,
    input wire [ 511:0] shadow_cfg,
    input wire [ 511:0] shadow_tloop,
    input wire [ 383:0] shadow_tpull,
    input wire [ 511:0] shadow_step,
    input wire [  15:0] direct_apply,
    input wire [  31:0] tlock,
    input wire [  31:0] rho_min
);

  localparam NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = 3;
  localparam COPIES = 2;
  localparam SPACING = NUM_CARRIERS;
  localparam SAMPLE_W = 2 * PZL_DATA_W;
  localparam GAINS_W = PZL_TED_GAINS_W;
  localparam CONFIG_W = 2 + 1 + GAINS_W + PZL_TPULL_W + PZL_TED_RATIO_W;
  localparam LOOP_CONFIG_W = GAINS_W + PZL_TPULL_W + PZL_TED_RATIO_W;
  localparam NORM_W = 1 + SLOT_W + 2 + SAMPLE_W + PZL_SCNT_W + LOOP_CONFIG_W;
  localparam STAGES = PZL_TED_NORM_STAGES;
  localparam NORM_LAT = PZL_TED_NORM_LAT;
  localparam LOCK_STAGES = 9;
  localparam [5:0] SINCE_MAX = 6'd63;
  localparam [32:0] STEP_HALF = 1 << (PZL_TED_RATIO_SHIFT - 1);

  // active row written from the shadows, as pzl_ted_entry forms it
  function [CONFIG_W-1:0] config_of;
    input [31:0] cfg;
    input [31:0] tloop;
    input [PZL_TPULL_W-1:0] tpull;
    input [31:0] step;
    reg [32:0] rounded;
    begin
      rounded = {1'b0, step} + STEP_HALF;
      config_of = {
        cfg[PZL_CFG_MU_LSB+:2],
        tloop[PZL_TED_HOP_EN_BIT],
        tloop[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        tloop[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
        tloop[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
        tloop[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W],
        tpull,
        rounded[32:PZL_TED_RATIO_SHIFT]
      };
    end
  endfunction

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

  // global registers, one set for both copies
  reg [31:0] ctx_tlock;
  reg [31:0] ctx_rho_min;

  always @(posedge clk) begin
    ctx_tlock   <= tlock;
    ctx_rho_min <= rho_min;
  end

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    // inputs registered so that they change at clock edges only
    reg                              itp_pre_valid = 1'b0;
    reg  [               SLOT_W-1:0] itp_pre_slot;
    reg                              itp_valid = 1'b0;
    reg  [               SLOT_W-1:0] itp_slot;
    reg  [                      2:0] itp_flags;
    reg  [           PZL_SCNT_W-1:0] itp_scnt;
    reg  [                     31:0] itp_data;
    reg  [      32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
    reg  [      32*NUM_CARRIERS-1:0] ctx_shadow_tloop;
    reg  [PZL_TPULL_W*NUM_CARRIERS-1:0] ctx_shadow_tpull;
    reg  [      32*NUM_CARRIERS-1:0] ctx_shadow_step;
    reg  [         NUM_CARRIERS-1:0] ctx_direct_apply;

    always @(posedge clk) begin
      itp_pre_valid    <= token_valid[k] && rst_n;
      itp_pre_slot     <= token_is_a[k] ? carrier_a : carrier_b;
      itp_valid        <= itp_pre_valid;
      itp_slot         <= itp_pre_slot;
      itp_flags        <= token_flags[3*k+:3];
      itp_scnt         <= token_count[8*k+:8];
      itp_data         <= token_data[32*k+:32];
      ctx_shadow_cfg   <= shadow_cfg[256*k+:256];
      ctx_shadow_tloop <= shadow_tloop[256*k+:256];
      ctx_shadow_tpull <= shadow_tpull[192*k+:192];
      ctx_shadow_step  <= shadow_step[256*k+:256];
      ctx_direct_apply <= direct_apply[8*k+:8];
    end

    wire                  ted_corr_valid;
    wire [    SLOT_W-1:0] ted_corr_slot;
    wire [PZL_STEP_W-1:0] ted_corr_value;
    wire [PZL_SCNT_W-1:0] ted_corr_target;
    wire                  ted_pre_valid;
    wire [    SLOT_W-1:0] ted_pre_slot;
    wire                  ted_valid;
    wire [    SLOT_W-1:0] ted_slot;
    wire                  ted_first;
    wire                  ted_apply;
    wire [PZL_DATA_W-1:0] ted_i;
    wire [PZL_DATA_W-1:0] ted_q;
    wire                  ted_tlock;
    wire                  ted_applied_valid;
    wire [    SLOT_W-1:0] ted_applied_slot;
    wire [NUM_CARRIERS-1:0] ted_lock;

    pzl_ted #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_ted (
        .clk              (clk),
        .rst_n            (rst_n),
        .itp_pre_valid    (itp_pre_valid),
        .itp_pre_slot     (itp_pre_slot),
        .itp_valid        (itp_valid),
        .itp_slot         (itp_slot),
        .itp_first        (itp_flags[0]),
        .itp_apply        (itp_flags[1]),
        .itp_ontime       (itp_flags[2]),
        .itp_scnt         (itp_scnt),
        .itp_i            (itp_data[15:0]),
        .itp_q            (itp_data[31:16]),
        .ctx_shadow_cfg   (ctx_shadow_cfg),
        .ctx_shadow_tloop (ctx_shadow_tloop),
        .ctx_shadow_tpull (ctx_shadow_tpull),
        .ctx_shadow_step  (ctx_shadow_step),
        .ctx_direct_apply (ctx_direct_apply),
        .ctx_tlock        (ctx_tlock),
        .ctx_rho_min      (ctx_rho_min),
        .ted_corr_valid   (ted_corr_valid),
        .ted_corr_slot    (ted_corr_slot),
        .ted_corr_value   (ted_corr_value),
        .ted_corr_target  (ted_corr_target),
        .ted_pre_valid    (ted_pre_valid),
        .ted_pre_slot     (ted_pre_slot),
        .ted_valid        (ted_valid),
        .ted_slot         (ted_slot),
        .ted_first        (ted_first),
        .ted_apply        (ted_apply),
        .ted_i            (ted_i),
        .ted_q            (ted_q),
        .ted_tlock        (ted_tlock),
        .ted_applied_valid(ted_applied_valid),
        .ted_applied_slot (ted_applied_slot),
        .ted_lock         (ted_lock)
    );

    // per-carrier words, picked by carrier A below
    wire [31:0] cfgs[NUM_CARRIERS];
    wire [31:0] tloops[NUM_CARRIERS];
    wire [PZL_TPULL_W-1:0] tpulls[NUM_CARRIERS];
    wire [31:0] steps[NUM_CARRIERS];
    wire [CONFIG_W-1:0] config_rows[NUM_CARRIERS];
    wire [SAMPLE_W-1:0] mid_rows[NUM_CARRIERS];
    wire [SAMPLE_W-1:0] prev_rows[NUM_CARRIERS];
    wire [PZL_TED_LOCK_WORD_W-1:0] lock_rows[NUM_CARRIERS];
    wire [PZL_TED_INTEG_W-1:0] integ_rows[NUM_CARRIERS];

    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_rows
      assign cfgs[c] = ctx_shadow_cfg[32*c+:32];
      assign tloops[c] = ctx_shadow_tloop[32*c+:32];
      assign tpulls[c] = ctx_shadow_tpull[PZL_TPULL_W*c+:PZL_TPULL_W];
      assign steps[c] = ctx_shadow_step[32*c+:32];
      assign config_rows[c] = u_ted.u_entry.u_config_ram.g_flops.g_row[c].row_q;
      assign mid_rows[c] = u_ted.u_entry.u_mid_ram.g_flops.g_row[c].row_q;
      assign prev_rows[c] = u_ted.u_detect.u_prev_ram.g_flops.g_row[c].row_q;
      assign lock_rows[c] = u_ted.u_lock.u_lock_ram.g_flops.g_row[c].row_q;
      assign integ_rows[c] = u_ted.u_loop.u_integ_ram.g_flops.g_row[c].row_q;
    end

    // stimulus seen by carrier A
    wire a_pre = itp_pre_valid && itp_pre_slot == carrier_a;
    wire a_token = itp_valid && itp_slot == carrier_a;
    wire [PZL_SCNT_W+34:0] a_token_word = {itp_flags, itp_scnt, itp_data};
    wire [31:0] a_cfg = cfgs[carrier_a];
    wire [31:0] a_tloop = tloops[carrier_a];
    wire [PZL_TPULL_W-1:0] a_tpull = tpulls[carrier_a];
    wire [31:0] a_step = steps[carrier_a];
    wire [96+PZL_TPULL_W-1:0] a_shadow = {a_cfg, a_tloop, a_tpull, a_step};
    wire a_apply = ctx_direct_apply[carrier_a];
    wire a_owed = u_ted.u_entry.config_owed[carrier_a];
    wire [CONFIG_W-1:0] a_config = config_of(a_cfg, a_tloop, a_tpull, a_step);

    // token spacing of every carrier, as pzl_formal_itp_token_spacing proves at the interpolator output
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_spacing
      reg [5:0] since = SINCE_MAX;
      wire announced = itp_pre_valid && itp_pre_slot == SLOT_W'(c);

      always @(posedge clk) begin
        if (itp_valid && itp_slot == SLOT_W'(c)) since <= 6'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;
      end

      always @* begin
        if (checking && announced) assume (since >= 6'(SPACING - 1) && !(itp_valid && itp_slot == SLOT_W'(c)));
      end
    end

    // carrier A's output tokens
    wire out_a = ted_valid && ted_slot == carrier_a;
    wire [4+2*PZL_DATA_W-1:0] out_word = {ted_first, ted_apply, ted_tlock, ted_i, ted_q};
    wire out_pre_a = ted_pre_valid && ted_pre_slot == carrier_a;
    wire corr_a = ted_corr_valid && ted_corr_slot == carrier_a;
    wire [PZL_STEP_W+PZL_SCNT_W-1:0] corr_word = {ted_corr_value, ted_corr_target};
    wire applied_a = ted_applied_valid && ted_applied_slot == carrier_a;
    wire lock_a = ted_lock[carrier_a];

    // carrier A in each stage
    wire in_s0 = u_ted.u_entry.valid_s0 && u_ted.u_entry.slot_s0 == carrier_a;
    wire in_s1 = u_ted.u_entry.valid_s1 && u_ted.u_entry.slot_s1 == carrier_a;
    wire [STAGES-1:0] in_norm;
    wire [LOCK_STAGES-1:0] in_lock;

    for (genvar stage = 0; stage < STAGES; stage++) begin : g_norm
      assign in_norm[stage] = u_ted.norm_valid[stage] && u_ted.norm_data[stage][NORM_W-2-:SLOT_W] == carrier_a;
    end

    for (genvar stage = 0; stage < LOCK_STAGES; stage++) begin : g_lock
      assign in_lock[stage] = u_ted.u_lock.token_valid[stage]
                              && u_ted.u_lock.token_data[stage][2*PZL_DATA_W+:SLOT_W] == carrier_a;
    end

    wire in_s11 = u_ted.u_lock.valid_s11 && u_ted.u_lock.slot_s11 == carrier_a;
    wire in_s22 = u_ted.u_detect.valid_s22 && u_ted.u_detect.slot_s22 == carrier_a;
    wire in_s23 = u_ted.u_detect.valid_s23 && u_ted.u_detect.slot_s23 == carrier_a;
    wire in_s24 = u_ted.u_detect.valid_s24 && u_ted.u_detect.slot_s24 == carrier_a;
    wire in_s25 = u_ted.u_detect.valid_s25 && u_ted.u_detect.slot_s25 == carrier_a;
    wire in_s26 = u_ted.u_loop.valid_s26 && u_ted.u_loop.slot_s26 == carrier_a;
    wire in_s27 = u_ted.u_loop.valid_s27 && u_ted.u_loop.slot_s27 == carrier_a;
    wire in_s28 = u_ted.u_loop.valid_s28 && u_ted.u_loop.slot_s28 == carrier_a;
    wire in_s29 = u_ted.u_loop.valid_s29 && u_ted.u_loop.slot_s29 == carrier_a;
    wire in_s30 = u_ted.u_loop.valid_s30 && u_ted.u_loop.slot_s30 == carrier_a;

    // normalizer source of each stage, index k holds stage k + 1
    wire [NORM_LAT:1] cordic_stage = u_ted.u_cordic.valid_pipe;
    wire [NORM_LAT:1] recip_stage = u_ted.u_norm_recip.valid_pipe;
    wire [NORM_LAT:1] direct_stage = {1'b0, u_ted.direct_valid};

    // carrier A's rows
    wire [CONFIG_W-1:0] config_row = a_owed ? a_config : config_rows[carrier_a];
    wire [CONFIG_W-1:0] config_s0 = a_owed ? a_config : u_ted.u_entry.config_read;
    wire [SAMPLE_W-1:0] mid_row = mid_rows[carrier_a];
    wire [SAMPLE_W-1:0] prev_row = prev_rows[carrier_a];
    wire [PZL_TED_LOCK_WORD_W-1:0] lock_row = lock_rows[carrier_a];
    wire [PZL_TED_INTEG_W-1:0] integ_row = integ_rows[carrier_a];
    wire [3:0] carrier_bits = {
      u_ted.u_entry.restart[carrier_a], u_ted.u_detect.prev_known[carrier_a], ted_lock[carrier_a], a_owed
    };
  end

  // carrier A's inputs are equal in both copies, in reset too
  always @* begin
    assume (g_copy[0].a_pre == g_copy[1].a_pre);
    if (g_copy[0].a_token) assume (g_copy[0].a_token_word == g_copy[1].a_token_word);
    assume (g_copy[0].a_shadow == g_copy[1].a_shadow);
    assume (g_copy[0].a_apply == g_copy[1].a_apply);
  end

  // The shadow lock keeps carrier A's shadows still while its commit is pending, which covers
  // the row load owed after a direct apply. The two copies may load at different cycles.
  reg owed_before = 1'b0;
  reg [96+PZL_TPULL_W-1:0] shadow_before;

  always @(posedge clk) begin
    owed_before   <= g_copy[0].a_owed || g_copy[1].a_owed;
    shadow_before <= g_copy[0].a_shadow;
  end

  always @* begin
    if (checking && owed_before) assume (g_copy[0].a_shadow == shadow_before);
  end

  // both copies start from one power-up state, including carrier A's rows without reset
  always @* begin
    if (!rst_n) begin
      assume (g_copy[0].config_rows[carrier_a] == g_copy[1].config_rows[carrier_a]);
      assume (g_copy[0].mid_row == g_copy[1].mid_row);
      assume (g_copy[0].prev_row == g_copy[1].prev_row);
      assume (g_copy[0].lock_row == g_copy[1].lock_row);
      assume (g_copy[0].integ_row == g_copy[1].integ_row);
    end
  end

  // Each cut block gives equal outputs in both copies when both copies passed it a token with
  // equal inputs the block's latency earlier. One bit per stage tracks that equality.
  wire cordic_in_s1 = g_copy[0].u_ted.cordic_valid_s1 && g_copy[1].u_ted.cordic_valid_s1
                      && `PZL_ISO_SAME(cordic_i_s1) && `PZL_ISO_SAME(cordic_q_s1);
  wire recip_in_s1 = g_copy[0].u_ted.recip_valid_s1 && g_copy[1].u_ted.recip_valid_s1
                     && `PZL_ISO_SAME(recip_i_s1) && `PZL_ISO_SAME(recip_q_s1) && `PZL_ISO_SAME(recip_rho_s1);
  wire lock_in_s1 = g_copy[0].u_ted.valid_s1 && g_copy[1].u_ted.valid_s1
                    && `PZL_ISO_SAME(i_s1) && `PZL_ISO_SAME(q_s1)
                    && `PZL_ISO_SAME(mid_i_s1) && `PZL_ISO_SAME(mid_q_s1)
                    && `PZL_ISO_SAME(lock_on_s1) && `PZL_ISO_SAME(lock_off_s1)
                    && `PZL_ISO_SAME(lock_avg_s1) && `PZL_ISO_SAME(hop_enable_s1);
  wire detect_in_s21 = g_copy[0].u_ted.valid_s21 && g_copy[1].u_ted.valid_s21
                       && `PZL_ISO_SAME(start_s21) && `PZL_ISO_SAME(mode_s21) && `PZL_ISO_SAME(norm_s21)
                       && `PZL_ISO_SAME(u_detect.prev_i_s21) && `PZL_ISO_SAME(u_detect.prev_q_s21)
                       && `PZL_ISO_SAME(mid_i_s21) && `PZL_ISO_SAME(mid_q_s21);
  wire loop_in_s24 = g_copy[0].u_ted.valid_s24 && g_copy[1].u_ted.valid_s24
                     && `PZL_ISO_SAME(gains_s24) && `PZL_ISO_SAME(ratio_s24)
                     && `PZL_ISO_SAME(tpull_s24) && `PZL_ISO_SAME(hop_s24);

  reg [NORM_LAT+1:2] cordic_same = '0;
  reg [NORM_LAT+1:2] recip_same = '0;
  reg [10:2] lock_same = '0;
  reg [25:22] detect_same = '0;
  reg [30:25] loop_same = '0;

  wire lock_word_s4 = lock_same[4] && `PZL_ISO_SAME(u_lock.word_s4);
  wire lock_word_s7 = lock_same[7] && `PZL_ISO_SAME(u_lock.locked_before_s7);
  wire loop_u_s25 = loop_same[25] && `PZL_ISO_SAME(u_s25);
  wire loop_integ_s28 = loop_same[28] && `PZL_ISO_SAME(u_loop.integ_s28);

  always @(posedge clk) begin
    cordic_same <= {cordic_same[NORM_LAT:2], cordic_in_s1};
    recip_same  <= {recip_same[NORM_LAT:2], recip_in_s1};
    lock_same   <= {lock_same[9:8], lock_word_s7, lock_same[6:5], lock_word_s4, lock_same[3:2], lock_in_s1};
    detect_same <= {detect_same[24:22], detect_in_s21};
    loop_same   <= {loop_same[29], loop_integ_s28, loop_same[27:26], loop_u_s25, loop_in_s24};
  end

  always @* begin
    if (cordic_same[NORM_LAT+1]) assume (`PZL_ISO_SAME(cordic_i_s20) && `PZL_ISO_SAME(cordic_q_s20));
    if (recip_same[NORM_LAT+1]) assume (`PZL_ISO_SAME(recip_i_s20) && `PZL_ISO_SAME(recip_q_s20));
    if (lock_word_s7) assume (`PZL_ISO_SAME(u_lock.word_write_s7));
    if (lock_same[10]) assume (`PZL_ISO_SAME(u_lock.hop_q_s10) && `PZL_ISO_SAME(u_lock.rise_s10)
                               && `PZL_ISO_SAME(u_lock.fall_s10));
    if (detect_same[25]) assume (`PZL_ISO_SAME(u_s25));
    if (loop_same[29]) assume (`PZL_ISO_SAME(u_loop.corr_s29));
    if (loop_same[30]) assume (`PZL_ISO_SAME(u_loop.integ_next_s30));
  end

  // isolation of carrier A's outputs
  wire token_same = g_copy[0].out_a == g_copy[1].out_a
                    && (!g_copy[0].out_a || g_copy[0].out_word == g_copy[1].out_word);
  wire pre_same = g_copy[0].out_pre_a == g_copy[1].out_pre_a;
  wire corr_same = g_copy[0].corr_a == g_copy[1].corr_a
                   && (!g_copy[0].corr_a || g_copy[0].corr_word == g_copy[1].corr_word);
  wire report_same = g_copy[0].applied_a == g_copy[1].applied_a && g_copy[0].lock_a == g_copy[1].lock_a;

  // carrier A's state is equal in both copies: entry stages
  wire input_same = g_copy[0].a_token == g_copy[1].a_token
                    && (!g_copy[0].a_token || g_copy[0].config_s0 == g_copy[1].config_s0);
  wire s0_same = g_copy[0].in_s0 == g_copy[1].in_s0
                 && (!g_copy[0].in_s0
                     || (`PZL_ISO_SAME(u_entry.ontime_s0) && `PZL_ISO_SAME(u_entry.first_s0)
                         && `PZL_ISO_SAME(u_entry.apply_s0) && `PZL_ISO_SAME(u_entry.mode_field_s0)
                         && `PZL_ISO_SAME(u_entry.hop_enable_s0) && `PZL_ISO_SAME(u_entry.gains_s0)
                         && `PZL_ISO_SAME(u_entry.tpull_s0) && `PZL_ISO_SAME(u_entry.ratio_s0)
                         && `PZL_ISO_SAME(u_entry.scnt_s0) && `PZL_ISO_SAME(u_entry.i_s0)
                         && `PZL_ISO_SAME(u_entry.q_s0)));
  wire one_source_s1 = g_copy[0].u_ted.cordic_valid_s1 || g_copy[0].u_ted.recip_valid_s1
                       || g_copy[0].u_ted.direct_valid_s1;
  wire s1_same = g_copy[0].in_s1 == g_copy[1].in_s1
                 && (!g_copy[0].in_s1
                     || (`PZL_ISO_SAME(start_s1) && `PZL_ISO_SAME(apply_s1) && `PZL_ISO_SAME(mode_s1)
                         && `PZL_ISO_SAME(target_s1) && `PZL_ISO_SAME(i_s1) && `PZL_ISO_SAME(q_s1)
                         && `PZL_ISO_SAME(mid_i_s1) && `PZL_ISO_SAME(mid_q_s1)
                         && `PZL_ISO_SAME(lock_on_s1) && `PZL_ISO_SAME(lock_off_s1)
                         && `PZL_ISO_SAME(lock_avg_s1) && `PZL_ISO_SAME(hop_enable_s1)
                         && `PZL_ISO_SAME(gains_s1) && `PZL_ISO_SAME(tpull_s1) && `PZL_ISO_SAME(ratio_s1)
                         && `PZL_ISO_SAME(cordic_valid_s1) && `PZL_ISO_SAME(recip_valid_s1)
                         && `PZL_ISO_SAME(direct_valid_s1) && one_source_s1
                         && (!g_copy[0].u_ted.cordic_valid_s1 || cordic_in_s1)
                         && (!g_copy[0].u_ted.recip_valid_s1 || recip_in_s1)
                         && lock_in_s1));

  // normalizer stages s2 to s21, the mu = 1 delay line and the cut normalizers beside them
  wire [STAGES-1:0] norm_same;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_norm_same
    wire held = `PZL_ISO_SAME(norm_data[stage]);
    wire source;

    if (stage < NORM_LAT) begin : g_source
      wire cordic = g_copy[0].cordic_stage[stage+1];
      wire recip = g_copy[0].recip_stage[stage+1];
      wire direct = g_copy[0].direct_stage[stage+1];
      wire direct_same = `PZL_ISO_SAME(g_direct[stage].sample_q);

      if (stage < NORM_LAT - 1) begin : g_inner
        assign source = cordic == g_copy[1].cordic_stage[stage+1]
                        && recip == g_copy[1].recip_stage[stage+1]
                        && direct == g_copy[1].direct_stage[stage+1]
                        && (cordic || recip || direct)
                        && (!cordic || cordic_same[stage+2])
                        && (!recip || recip_same[stage+2])
                        && (!direct || direct_same);
      end else begin : g_last
        assign source = cordic == g_copy[1].cordic_stage[stage+1]
                        && recip == g_copy[1].recip_stage[stage+1]
                        && (!cordic || cordic_same[stage+2])
                        && (!recip || recip_same[stage+2])
                        && (cordic || recip || direct_same);
      end
    end else begin : g_output
      assign source = `PZL_ISO_SAME(norm_s21) && `PZL_ISO_SAME(u_detect.prev_i_s21)
                      && `PZL_ISO_SAME(u_detect.prev_q_s21) && detect_in_s21;
    end

    // the lock stages s2 to s10 run beside the normalizer, and the hop flag of s10 is delayed
    // beside stages s11 to s21
    wire beside;

    if (stage >= LOCK_STAGES) begin : g_hop
      assign beside = `PZL_ISO_SAME(hop_pipe[stage-LOCK_STAGES]);
    end else begin : g_lock
      assign beside = g_copy[0].in_lock[stage] && g_copy[1].in_lock[stage];
    end

    assign norm_same[stage] = g_copy[0].in_norm[stage] == g_copy[1].in_norm[stage]
                              && (!g_copy[0].in_norm[stage] || (held && source && beside));
  end

  // lock stages s2 to s11
  wire [LOCK_STAGES-1:0] lock_stage_same;

  for (genvar stage = 0; stage < LOCK_STAGES; stage++) begin : g_lock_same
    wire cut_same = stage == 2 ? lock_word_s4 : (stage == 5 ? lock_word_s7 : lock_same[stage+2]);

    assign lock_stage_same[stage] = g_copy[0].in_lock[stage] == g_copy[1].in_lock[stage]
                                    && (!g_copy[0].in_lock[stage]
                                        || (`PZL_ISO_SAME(u_lock.token_data[stage]) && cut_same));
  end

  wire s11_same = g_copy[0].in_s11 == g_copy[1].in_s11
                  && (!g_copy[0].in_s11 || g_copy[0].out_word == g_copy[1].out_word);

  // detector and loop filter stages s22 to s30
  wire s22_same = g_copy[0].in_s22 == g_copy[1].in_s22
                  && (!g_copy[0].in_s22
                      || (`PZL_ISO_SAME(u_detect.start_s22) && `PZL_ISO_SAME(u_detect.mode_s22)
                          && `PZL_ISO_SAME(u_detect.target_s22) && detect_same[22]
                          && g_copy[0].u_ted.loop_config_valid[1] && g_copy[1].u_ted.loop_config_valid[1]
                          && `PZL_ISO_SAME(g_loop_config[0].config_q) && `PZL_ISO_SAME(hop_pipe[11])));
  wire s23_same = g_copy[0].in_s23 == g_copy[1].in_s23
                  && (!g_copy[0].in_s23
                      || (`PZL_ISO_SAME(u_detect.start_s23) && `PZL_ISO_SAME(u_detect.mode_s23)
                          && `PZL_ISO_SAME(u_detect.target_s23) && detect_same[23]
                          && g_copy[0].u_ted.loop_config_valid[2] && g_copy[1].u_ted.loop_config_valid[2]
                          && `PZL_ISO_SAME(g_loop_config[1].config_q) && `PZL_ISO_SAME(hop_pipe[12])));
  wire s24_same = g_copy[0].in_s24 == g_copy[1].in_s24
                  && (!g_copy[0].in_s24
                      || (`PZL_ISO_SAME(u_detect.start_s24) && `PZL_ISO_SAME(u_detect.mode_s24)
                          && `PZL_ISO_SAME(u_detect.target_s24) && detect_same[24]
                          && `PZL_ISO_SAME(g_loop_config[2].config_q) && `PZL_ISO_SAME(hop_pipe[13])
                          && loop_in_s24));
  wire s25_same = g_copy[0].in_s25 == g_copy[1].in_s25
                  && (!g_copy[0].in_s25
                      || (`PZL_ISO_SAME(u_detect.start_s25) && `PZL_ISO_SAME(u_detect.target_s25)
                          && detect_same[25] && loop_same[25]));
  wire s26_same = g_copy[0].in_s26 == g_copy[1].in_s26
                  && (!g_copy[0].in_s26
                      || (`PZL_ISO_SAME(u_loop.start_s26) && `PZL_ISO_SAME(u_loop.target_s26) && loop_same[26]));
  wire s27_same = g_copy[0].in_s27 == g_copy[1].in_s27
                  && (!g_copy[0].in_s27
                      || (`PZL_ISO_SAME(u_loop.start_s27) && `PZL_ISO_SAME(u_loop.target_s27) && loop_same[27]));
  wire s28_same = g_copy[0].in_s28 == g_copy[1].in_s28
                  && (!g_copy[0].in_s28
                      || (`PZL_ISO_SAME(u_loop.start_s28) && `PZL_ISO_SAME(u_loop.target_s28) && loop_integ_s28));
  wire s29_same = g_copy[0].in_s29 == g_copy[1].in_s29
                  && (!g_copy[0].in_s29 || (`PZL_ISO_SAME(u_loop.target_s29) && loop_same[29]));
  wire s30_same = g_copy[0].in_s30 == g_copy[1].in_s30 && (!g_copy[0].in_s30 || loop_same[30]);

  wire rows_same = g_copy[0].config_row == g_copy[1].config_row
                   && g_copy[0].mid_row == g_copy[1].mid_row
                   && g_copy[0].prev_row == g_copy[1].prev_row
                   && g_copy[0].lock_row == g_copy[1].lock_row
                   && g_copy[0].integ_row == g_copy[1].integ_row
                   && g_copy[0].carrier_bits[3:1] == g_copy[1].carrier_bits[3:1];

  // checked in the reset cycle too, so that an induction never starts inside a reset
  wire reset_quiet = rst_n || !(g_copy[0].itp_pre_valid || g_copy[0].itp_valid
                                || g_copy[1].itp_pre_valid || g_copy[1].itp_valid);

  always @* begin
    pzl_formal_isoted_token: assert (token_same);
    pzl_formal_isoted_pre: assert (pre_same);
    pzl_formal_isoted_corr: assert (corr_same);
    pzl_formal_isoted_report: assert (report_same);
`ifndef SPEC_ONLY
    pzl_formal_isoted_reset_state: assert (reset_quiet);
    pzl_formal_isoted_entry_state: assert (input_same && s0_same && s1_same);
    pzl_formal_isoted_norm_state: assert (norm_same == '1);
    pzl_formal_isoted_lock_state: assert (lock_stage_same == '1 && s11_same);
    pzl_formal_isoted_loop_state: assert (s22_same && s23_same && s24_same && s25_same && s26_same
                                          && s27_same && s28_same && s29_same && s30_same);
    pzl_formal_isoted_row_state: assert (rows_same);
`endif
  end

`ifdef COVER
  // carrier A's symbol leaves while the copies disagree on carrier B
  wire b_differs = g_copy[0].ted_valid != g_copy[1].ted_valid || g_copy[0].itp_valid != g_copy[1].itp_valid;

  always @* begin
    if (checking) begin
      pzl_formal_cover_isoted_token: cover (g_copy[0].out_a && b_differs);
      pzl_formal_cover_isoted_owed: cover (g_copy[0].a_owed != g_copy[1].a_owed && g_copy[0].a_token);
    end
  end
`endif

endmodule

`undef PZL_ISO_SAME
