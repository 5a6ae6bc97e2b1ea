module pzl_interp (
    clk,
    rst_n,
    mf_pre_valid,
    mf_pre_slot,
    mf_valid,
    mf_slot,
    mf_first,
    mf_scnt,
    mf_i,
    mf_q,
    ctx_shadow_cfg,
    ctx_shadow_step,
    ctx_mark_pending,
    ctx_direct_apply,
    ted_corr_valid,
    ted_corr_slot,
    ted_corr_value,
    ted_corr_target,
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
    itp_mark_valid,
    itp_mark_slot,
    itp_mark_target,
    itp_applied_valid,
    itp_applied_slot
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam HIST_W = PZL_ITP_HIST_W;
  localparam FLAGS_W = 2;
  localparam MU_ROUND_W = PZL_ITP_FMU_W + 2;
  localparam TOKEN_W = 3 + SLOT_W + PZL_SCNT_W;
  localparam ACTIVE_W = PZL_STEP_W + 1;

  localparam [PZL_SCNT_W-1:0] MARK_OFFSET = PZL_ITP_K_A[PZL_SCNT_W-1:0];
  localparam [PZL_ITP_FMU_W-1:0] MU_MAX = {PZL_ITP_FMU_W{1'b1}};
  localparam [NUM_CARRIERS-1:0] ONE_HOT_BASE = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire mf_pre_valid;
  input wire [SLOT_W-1:0] mf_pre_slot;
  input wire mf_valid;
  input wire [SLOT_W-1:0] mf_slot;
  input wire mf_first;
  input wire [PZL_SCNT_W-1:0] mf_scnt;
  input wire signed [PZL_DATA_W-1:0] mf_i;
  input wire signed [PZL_DATA_W-1:0] mf_q;

  // only the enable bit of the configuration is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PZL_STEP_W*NUM_CARRIERS-1:0] ctx_shadow_step;
  input wire [NUM_CARRIERS-1:0] ctx_mark_pending;
  input wire [NUM_CARRIERS-1:0] ctx_direct_apply;

  input wire ted_corr_valid;
  input wire [SLOT_W-1:0] ted_corr_slot;
  input wire [PZL_STEP_W-1:0] ted_corr_value;
  input wire [PZL_SCNT_W-1:0] ted_corr_target;

  output wire itp_pre_valid;
  output wire [SLOT_W-1:0] itp_pre_slot;
  output wire itp_valid;
  output wire [SLOT_W-1:0] itp_slot;
  output wire itp_first;
  output wire itp_apply;
  output wire itp_ontime;
  output wire [PZL_SCNT_W-1:0] itp_scnt;
  output wire signed [PZL_DATA_W-1:0] itp_i;
  output wire signed [PZL_DATA_W-1:0] itp_q;

  output wire itp_mark_valid;
  output wire [SLOT_W-1:0] itp_mark_slot;
  output wire [PZL_SCNT_W-1:0] itp_mark_target;

  output wire itp_applied_valid;
  output wire [SLOT_W-1:0] itp_applied_slot;

  genvar carrier;

  reg [NUM_CARRIERS-1:0] nco_marked;

  // context word, read one cycle ahead and written back from s4
  wire [PZL_ITP_CTX_W-1:0] context_s0;
  wire [PZL_ITP_CTX_W-1:0] context_next_s4;
  reg valid_s4;
  reg [SLOT_W-1:0] slot_s4;

  pzl_ram_1r1w #(
      .WIDTH(PZL_ITP_CTX_W),
      .DEPTH(NUM_CARRIERS)
  ) u_context (
      .clk    (clk),
      .rd_en  (mf_pre_valid),
      .rd_addr(mf_pre_slot),
      .rd_data(context_s0),
      .wr_en  (valid_s4),
      .wr_addr(slot_s4),
      .wr_data(context_next_s4)
  );

  // a first token starts from the initial state, so the word it reads is never used
  wire [PZL_STEP_W-1:0] time_s0 =
      mf_first ? PZL_ITP_T_FIRST : context_s0[PZL_ITP_CTX_TIME_LSB+:PZL_STEP_W];
  wire [PZL_STEP_W-1:0] corr_state_s0 =
      mf_first ? {PZL_STEP_W{1'b0}} : context_s0[PZL_ITP_CTX_CORR_LSB+:PZL_STEP_W];
  wire [HIST_W-1:0] hist_i_s0 =
      mf_first ? {HIST_W{1'b0}} : context_s0[PZL_ITP_CTX_HIST_I_LSB+:HIST_W];
  wire [HIST_W-1:0] hist_q_s0 =
      mf_first ? {HIST_W{1'b0}} : context_s0[PZL_ITP_CTX_HIST_Q_LSB+:HIST_W];
  wire ontime_state_s0 = mf_first | context_s0[PZL_ITP_CTX_ONTIME_BIT];
  wire first_state_s0 = mf_first | context_s0[PZL_ITP_CTX_FIRST_BIT];

  // active configuration, read one cycle ahead like the context word
  wire [ACTIVE_W-1:0] active_s0;
  wire token_load_s0;
  wire load_valid_s0;
  wire [SLOT_W-1:0] load_slot_s0;
  wire [NUM_CARRIERS-1:0] load_owed;
  wire [PZL_STEP_W-1:0] shadow_step_s0 = ctx_shadow_step[load_slot_s0*PZL_STEP_W+:PZL_STEP_W];
  wire shadow_enable_s0 = ctx_shadow_cfg[load_slot_s0*REG_W+PZL_CFG_ENABLE_BIT];

  pzl_ram_1r1w #(
      .WIDTH(ACTIVE_W),
      .DEPTH(NUM_CARRIERS)
  ) u_active (
      .clk    (clk),
      .rd_en  (mf_pre_valid),
      .rd_addr(mf_pre_slot),
      .rd_data(active_s0),
      .wr_en  (load_valid_s0),
      .wr_addr(load_slot_s0),
      .wr_data({shadow_enable_s0, shadow_step_s0})
  );

  // A carrier that owes a direct apply strobes on the shadow enable. The owed bit selects it
  // rather than token_load, which depends on the mark and so on the strobe.
  wire owed_s0 = load_owed[mf_slot];
  wire enable_s0 = owed_s0 ? shadow_enable_s0 : active_s0[PZL_STEP_W];
  wire [PZL_STEP_W-1:0] step_s0 = token_load_s0 ? shadow_step_s0 : active_s0[PZL_STEP_W-1:0];

  // strobe decision and commit mark
  wire time_below_one_s0 = time_s0[PZL_STEP_W-1:PZL_MU_W] == {PZL_ITP_INT_W{1'b0}};
  wire strobe_s0 = mf_valid & enable_s0 & time_below_one_s0;
  wire ontime_s0 = strobe_s0 & ontime_state_s0;
  wire mark_s0 = ontime_s0 & ctx_mark_pending[mf_slot] & ~nco_marked[mf_slot];

  wire [NUM_CARRIERS-1:0] mark_select_s0 =
      mark_s0 ? (ONE_HOT_BASE << mf_slot) : {NUM_CARRIERS{1'b0}};

  pzl_cfg_load #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_cfg_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(ctx_direct_apply),
      .pre_valid       (mf_pre_valid),
      .pre_slot        (mf_pre_slot),
      .token_valid     (mf_valid),
      .token_slot      (mf_slot),
      .token_apply     (mark_s0),
      .token_load      (token_load_s0),
      .load_valid      (load_valid_s0),
      .load_slot       (load_slot_s0),
      .owed            (load_owed)
  );

  // the mark and its apply report leave in the input cycle without a register, because the
  // ingress expects the target in the cycle the sample reaches the interpolator.
  assign itp_mark_valid = mark_s0;
  assign itp_mark_slot = mf_slot;
  assign itp_mark_target = mf_scnt + MARK_OFFSET;
  assign itp_applied_valid = mark_s0;
  assign itp_applied_slot = mf_slot;

  // mark flags
  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_marked
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nco_marked[carrier] <= 1'b0;
        end else if (!ctx_mark_pending[carrier]) begin
          nco_marked[carrier] <= 1'b0;
        end else if (mark_select_s0[carrier]) begin
          nco_marked[carrier] <= 1'b1;
        end
      end
    end
  endgenerate

  // stage 1 registers
  reg valid_s1;
  reg strobe_s1;
  reg [SLOT_W-1:0] slot_s1;
  reg first_s1;
  reg [PZL_SCNT_W-1:0] scnt_s1;
  reg [PZL_STEP_W-1:0] time_s1;
  reg [PZL_STEP_W-1:0] step_s1;
  reg [PZL_STEP_W-1:0] corr_state_s1;
  reg ontime_next_s1;
  reg first_next_s1;
  reg [TOKEN_W-1:0] token_s1;
  reg signed [PZL_DATA_W-1:0] sample_a_i_s1;
  reg signed [PZL_DATA_W-1:0] sample_b_i_s1;
  reg signed [PZL_DATA_W-1:0] sample_c_i_s1;
  reg signed [PZL_DATA_W-1:0] sample_d_i_s1;
  reg signed [PZL_DATA_W-1:0] sample_a_q_s1;
  reg signed [PZL_DATA_W-1:0] sample_b_q_s1;
  reg signed [PZL_DATA_W-1:0] sample_c_q_s1;
  reg signed [PZL_DATA_W-1:0] sample_d_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      strobe_s1 <= 1'b0;
    end else begin
      valid_s1  <= mf_valid;
      strobe_s1 <= strobe_s0;
    end
  end

  wire clk_s1;

  pzl_clock_gate u_gate_s1 (
      .clk        (clk),
      .enable     (mf_valid),
      .test_enable(1'b0),
      .gated_clk  (clk_s1)
  );

  // the three newest samples are the history written back, so they load on every token
  always @(posedge clk_s1) begin
    slot_s1        <= mf_slot;
    first_s1       <= mf_first;
    scnt_s1        <= mf_scnt;
    time_s1        <= time_s0;
    step_s1        <= step_s0;
    corr_state_s1  <= corr_state_s0;
    ontime_next_s1 <= ontime_state_s0 ^ strobe_s0;
    first_next_s1  <= first_state_s0 & ~strobe_s0;
    token_s1       <= {ontime_s0, strobe_s0 & first_state_s0, mark_s0, mf_slot, mf_scnt};
    sample_b_i_s1  <= hist_i_s0[2*PZL_DATA_W-1-:PZL_DATA_W];
    sample_c_i_s1  <= hist_i_s0[PZL_DATA_W-1:0];
    sample_d_i_s1  <= mf_i;
    sample_b_q_s1  <= hist_q_s0[2*PZL_DATA_W-1-:PZL_DATA_W];
    sample_c_q_s1  <= hist_q_s0[PZL_DATA_W-1:0];
    sample_d_q_s1  <= mf_q;
  end

  always @(posedge clk) begin
    if (strobe_s0) begin
      sample_a_i_s1 <= hist_i_s0[HIST_W-1-:PZL_DATA_W];
      sample_a_q_s1 <= hist_q_s0[HIST_W-1-:PZL_DATA_W];
    end
  end

  wire [2*HIST_W-1:0] hist_next_s1 = {
    sample_b_q_s1, sample_c_q_s1, sample_d_q_s1, sample_b_i_s1, sample_c_i_s1, sample_d_i_s1
  };

  // correction queue
  wire queue_hit_s1;
  wire [PZL_STEP_W-1:0] head_value_s1;

  pzl_interp_queue #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .ted_corr_valid (ted_corr_valid),
      .ted_corr_slot  (ted_corr_slot),
      .ted_corr_value (ted_corr_value),
      .ted_corr_target(ted_corr_target),
      .valid_s0       (mf_valid),
      .slot_s0        (mf_slot),
      .first_s0       (mf_first),
      .valid_s1       (valid_s1),
      .slot_s1        (slot_s1),
      .first_s1       (first_s1),
      .scnt_s1        (scnt_s1),
      .hit_s1         (queue_hit_s1),
      .head_value_s1  (head_value_s1)
  );

  // a first token never hits, and its stored correction is already zero
  wire [PZL_STEP_W-1:0] corr_s1 = queue_hit_s1 ? head_value_s1 : corr_state_s1;

  // round mu for the farrow multipliers
  wire [MU_ROUND_W-1:0] mu_inc_s1 = {1'b0, time_s1[PZL_MU_W-1:PZL_ITP_MU_DROP]} + 1'b1;
  wire [PZL_ITP_FMU_W-1:0] mu_round_s1 =
      mu_inc_s1[MU_ROUND_W-1] ? MU_MAX : mu_inc_s1[PZL_ITP_FMU_W:1];

  // stage 2 registers
  reg valid_s2;
  reg [SLOT_W-1:0] slot_s2;
  reg [PZL_STEP_W-1:0] time_s2;
  reg [PZL_STEP_W-1:0] step_s2;
  reg [PZL_STEP_W-1:0] corr_s2;
  reg [FLAGS_W-1:0] flags_s2;
  reg [2*HIST_W-1:0] hist_s2;
  reg [PZL_ITP_FMU_W-1:0] mu_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  wire clk_s2;

  pzl_clock_gate u_gate_s2 (
      .clk        (clk),
      .enable     (valid_s1),
      .test_enable(1'b0),
      .gated_clk  (clk_s2)
  );

  always @(posedge clk_s2) begin
    slot_s2  <= slot_s1;
    time_s2  <= time_s1;
    step_s2  <= step_s1;
    corr_s2  <= corr_s1;
    flags_s2 <= {first_next_s1, ontime_next_s1};
    hist_s2  <= hist_next_s1;
  end

  always @(posedge clk) begin
    if (strobe_s1) begin
      mu_s2 <= mu_round_s1;
    end
  end

  // step plus correction, low half
  wire [PZL_ITP_HALF_W:0] sum_low_s2 =
      {1'b0, step_s2[PZL_ITP_HALF_W-1:0]} + {1'b0, corr_s2[PZL_ITP_HALF_W-1:0]};

  reg valid_s3;
  reg [SLOT_W-1:0] slot_s3;
  reg [PZL_STEP_W-1:0] time_s3;
  reg [PZL_ITP_HALF_W:0] sum_low_s3;
  reg [PZL_ITP_HALF_W-1:0] step_high_s3;
  reg [PZL_STEP_W-1:0] corr_s3;
  reg [FLAGS_W-1:0] flags_s3;
  reg [2*HIST_W-1:0] hist_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  wire clk_s3;

  pzl_clock_gate u_gate_s3 (
      .clk        (clk),
      .enable     (valid_s2),
      .test_enable(1'b0),
      .gated_clk  (clk_s3)
  );

  always @(posedge clk_s3) begin
    slot_s3      <= slot_s2;
    time_s3      <= time_s2;
    sum_low_s3   <= sum_low_s2;
    step_high_s3 <= step_s2[PZL_STEP_W-1:PZL_ITP_HALF_W];
    corr_s3      <= corr_s2;
    flags_s3     <= flags_s2;
    hist_s3      <= hist_s2;
  end

  // high half and clamp of W to [1, 4)
  localparam SUM_HIGH_W = PZL_ITP_SUM_W - PZL_ITP_HALF_W;

  wire [PZL_ITP_HALF_W-1:0] corr_high_s3 = corr_s3[PZL_STEP_W-1:PZL_ITP_HALF_W];
  wire [SUM_HIGH_W-1:0] sum_high_s3 =
      {2'b00, step_high_s3} + {{2{corr_high_s3[PZL_ITP_HALF_W-1]}}, corr_high_s3} +
      {{(SUM_HIGH_W - 1) {1'b0}}, sum_low_s3[PZL_ITP_HALF_W]};
  wire [PZL_ITP_SUM_W-1:0] sum_s3 = {sum_high_s3, sum_low_s3[PZL_ITP_HALF_W-1:0]};
  wire sum_negative_s3 = sum_s3[PZL_ITP_SUM_W-1];
  wire sum_below_s3 =
      sum_negative_s3 | (sum_s3[PZL_ITP_SUM_W-1:PZL_MU_W] == {(PZL_ITP_SUM_W - PZL_MU_W) {1'b0}});
  wire sum_above_s3 = ~sum_negative_s3 & sum_s3[PZL_STEP_W];
  wire [PZL_STEP_W-1:0] width_s3 =
      sum_below_s3 ? PZL_ITP_ONE : (sum_above_s3 ? PZL_ITP_W_MAX : sum_s3[PZL_STEP_W-1:0]);

  reg [PZL_STEP_W-1:0] time_s4;
  reg [PZL_STEP_W-1:0] width_s4;
  reg [PZL_STEP_W-1:0] corr_s4;
  reg [FLAGS_W-1:0] flags_s4;
  reg [2*HIST_W-1:0] hist_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  wire clk_s4;

  pzl_clock_gate u_gate_s4 (
      .clk        (clk),
      .enable     (valid_s3),
      .test_enable(1'b0),
      .gated_clk  (clk_s4)
  );

  always @(posedge clk_s4) begin
    slot_s4  <= slot_s3;
    time_s4  <= time_s3;
    width_s4 <= width_s3;
    corr_s4  <= corr_s3;
    flags_s4 <= flags_s3;
    hist_s4  <= hist_s3;
  end

  // nco write-back, a disabled carrier keeps ticking
  wire tick_s4 = time_s4[PZL_STEP_W-1:PZL_MU_W] == {PZL_ITP_INT_W{1'b0}};
  wire [PZL_STEP_W-1:0] mu_minus_one_s4 = {{PZL_ITP_INT_W{1'b1}}, time_s4[PZL_MU_W-1:0]};
  wire [PZL_ITP_INT_W-1:0] time_int_s4 = time_s4[PZL_STEP_W-1:PZL_MU_W] - 1'b1;
  wire [PZL_STEP_W-1:0] time_next_s4 =
      tick_s4 ? (width_s4 + mu_minus_one_s4) : {time_int_s4, time_s4[PZL_MU_W-1:0]};

  assign context_next_s4 = {flags_s4, hist_s4, corr_s4, time_next_s4};

  // token delay to the output
  reg [PZL_ITP_LAT:2] strobe_pipe;
  reg [TOKEN_W-1:0] token_pipe[2:PZL_ITP_LAT];
  genvar stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_pipe <= {(PZL_ITP_LAT - 1) {1'b0}};
    end else begin
      strobe_pipe <= {strobe_pipe[PZL_ITP_LAT-1:2], strobe_s1};
    end
  end

  always @(posedge clk) begin
    if (strobe_s1) begin
      token_pipe[2] <= token_s1;
    end
  end

  generate
    for (stage = 3; stage <= PZL_ITP_LAT; stage = stage + 1) begin : g_token
      always @(posedge clk) begin
        if (strobe_pipe[stage-1]) begin
          token_pipe[stage] <= token_pipe[stage-1];
        end
      end
    end
  endgenerate

  // farrow rails
  wire signed [PZL_DATA_W-1:0] interp_i_s10;
  wire signed [PZL_DATA_W-1:0] interp_q_s10;

  pzl_interp_farrow #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_farrow_i (
      .clk        (clk),
      .rst_n      (rst_n),
      .strobe_s1  (strobe_s1),
      .sample_a_s1(sample_a_i_s1),
      .sample_b_s1(sample_b_i_s1),
      .sample_c_s1(sample_c_i_s1),
      .sample_d_s1(sample_d_i_s1),
      .mu_s2      (mu_s2),
      .interp_s10 (interp_i_s10)
  );

  pzl_interp_farrow #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_farrow_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .strobe_s1  (strobe_s1),
      .sample_a_s1(sample_a_q_s1),
      .sample_b_s1(sample_b_q_s1),
      .sample_c_s1(sample_c_q_s1),
      .sample_d_s1(sample_d_q_s1),
      .mu_s2      (mu_s2),
      .interp_s10 (interp_q_s10)
  );

  // strobe token
  wire [TOKEN_W-1:0] token_s10 = token_pipe[PZL_ITP_LAT];

  // next cycle's token, for the read one cycle ahead in pzl_ted
  assign itp_pre_valid = strobe_pipe[PZL_ITP_LAT-1];
  assign itp_pre_slot = token_pipe[PZL_ITP_LAT-1][PZL_SCNT_W+:SLOT_W];

  assign itp_valid = strobe_pipe[PZL_ITP_LAT];
  assign itp_ontime = token_s10[TOKEN_W-1];
  assign itp_first = token_s10[TOKEN_W-2];
  assign itp_apply = token_s10[TOKEN_W-3];
  assign itp_slot = token_s10[PZL_SCNT_W+:SLOT_W];
  assign itp_scnt = token_s10[PZL_SCNT_W-1:0];
  assign itp_i = interp_i_s10;
  assign itp_q = interp_q_s10;

endmodule
