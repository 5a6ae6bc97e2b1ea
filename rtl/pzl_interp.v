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
    ctx_pending,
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
  localparam HIST_W = PZL_ITP_HIST * PZL_DATA_W;
  localparam QUEUE_ENTRIES = NUM_CARRIERS * PZL_CORR_QUEUE;
  localparam QUEUE_INDEX_W = SLOT_W + PZL_ITP_QUEUE_AW;
  localparam MU_ROUND_W = PZL_ITP_FMU_W + 2;
  localparam TOKEN_W = 3 + SLOT_W + PZL_SCNT_W;

  localparam [PZL_SCNT_W-1:0] MARK_OFFSET = PZL_ITP_K_A[PZL_SCNT_W-1:0];
  localparam [PZL_ITP_FMU_W-1:0] MU_MAX = {PZL_ITP_FMU_W{1'b1}};
  localparam [PZL_ITP_COUNT_W-1:0] QUEUE_FULL = PZL_CORR_QUEUE;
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
  input wire [NUM_CARRIERS-1:0] ctx_pending;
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

  // per-carrier state
  reg [PZL_STEP_W-1:0] nco_time[0:NUM_CARRIERS-1];
  reg [NUM_CARRIERS-1:0] nco_ontime;
  reg [NUM_CARRIERS-1:0] nco_first;
  reg [NUM_CARRIERS-1:0] nco_marked;
  reg [NUM_CARRIERS-1:0] active_enable;
  reg [PZL_STEP_W-1:0] active_step[0:NUM_CARRIERS-1];
  reg [PZL_STEP_W-1:0] corr_current[0:NUM_CARRIERS-1];
  reg [HIST_W-1:0] hist_i[0:NUM_CARRIERS-1];
  reg [HIST_W-1:0] hist_q[0:NUM_CARRIERS-1];

  reg [PZL_STEP_W-1:0] queue_value[0:QUEUE_ENTRIES-1];
  reg [PZL_SCNT_W-1:0] queue_target[0:QUEUE_ENTRIES-1];
  reg [PZL_ITP_QUEUE_AW-1:0] queue_head[0:NUM_CARRIERS-1];
  reg [PZL_ITP_COUNT_W-1:0] queue_count[0:NUM_CARRIERS-1];

  // strobe decision and commit mark
  wire [PZL_STEP_W-1:0] time_s0 = mf_first ? PZL_ITP_T_FIRST : nco_time[mf_slot];
  wire ontime_state_s0 = mf_first | nco_ontime[mf_slot];
  wire first_state_s0 = mf_first | nco_first[mf_slot];
  wire time_below_one_s0 = time_s0[PZL_STEP_W-1:PZL_MU_W] == {PZL_ITP_INT_W{1'b0}};
  wire strobe_s0 = mf_valid & active_enable[mf_slot] & time_below_one_s0;
  wire ontime_s0 = strobe_s0 & ontime_state_s0;
  wire mark_s0 = ontime_s0 & ctx_pending[mf_slot] & ~nco_marked[mf_slot];

  wire [NUM_CARRIERS-1:0] token_select_s0 =
      mf_valid ? (ONE_HOT_BASE << mf_slot) : {NUM_CARRIERS{1'b0}};
  wire [NUM_CARRIERS-1:0] mark_select_s0 =
      mark_s0 ? (ONE_HOT_BASE << mf_slot) : {NUM_CARRIERS{1'b0}};

  // the mark and its apply report leave in the input cycle without a register, because the
  // ingress expects the target in the cycle the sample reaches the interpolator.
  assign itp_mark_valid = mark_s0;
  assign itp_mark_slot = mf_slot;
  assign itp_mark_target = mf_scnt + MARK_OFFSET;
  assign itp_applied_valid = mark_s0;
  assign itp_applied_slot = mf_slot;

  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_control
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nco_ontime[carrier]    <= 1'b1;
          nco_first[carrier]     <= 1'b1;
          nco_marked[carrier]    <= 1'b0;
          active_enable[carrier] <= 1'b0;
          active_step[carrier]   <= PZL_STEP_RESET;
        end else begin
          if (token_select_s0[carrier]) begin
            nco_ontime[carrier] <= ontime_state_s0 ^ strobe_s0;
            nco_first[carrier]  <= first_state_s0 & ~strobe_s0;
          end

          if (!ctx_pending[carrier]) begin
            nco_marked[carrier] <= 1'b0;
          end else if (mark_select_s0[carrier]) begin
            nco_marked[carrier] <= 1'b1;
          end

          if (ctx_direct_apply[carrier] || mark_select_s0[carrier]) begin
            active_enable[carrier] <= ctx_shadow_cfg[carrier*REG_W+PZL_CFG_ENABLE_BIT];
            active_step[carrier]   <= ctx_shadow_step[carrier*PZL_STEP_W+:PZL_STEP_W];
          end
        end
      end
    end
  endgenerate

  // sample history
  wire [HIST_W-1:0] hist_i_s0 = mf_first ? {HIST_W{1'b0}} : hist_i[mf_slot];
  wire [HIST_W-1:0] hist_q_s0 = mf_first ? {HIST_W{1'b0}} : hist_q[mf_slot];

  always @(posedge clk) begin
    if (mf_valid) begin
      hist_i[mf_slot] <= {hist_i_s0[HIST_W-PZL_DATA_W-1:0], mf_i};
      hist_q[mf_slot] <= {hist_q_s0[HIST_W-PZL_DATA_W-1:0], mf_q};
    end
  end

  // stage 1 registers
  reg valid_s1;
  reg strobe_s1;
  reg [SLOT_W-1:0] slot_s1;
  reg first_s1;
  reg [PZL_SCNT_W-1:0] scnt_s1;
  reg [PZL_STEP_W-1:0] time_s1;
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

  always @(posedge clk) begin
    if (mf_valid) begin
      slot_s1  <= mf_slot;
      first_s1 <= mf_first;
      scnt_s1  <= mf_scnt;
      time_s1  <= time_s0;
      token_s1 <= {ontime_s0, strobe_s0 & first_state_s0, mark_s0, mf_slot, mf_scnt};
    end
    if (strobe_s0) begin
      sample_a_i_s1 <= hist_i_s0[HIST_W-1-:PZL_DATA_W];
      sample_b_i_s1 <= hist_i_s0[2*PZL_DATA_W-1-:PZL_DATA_W];
      sample_c_i_s1 <= hist_i_s0[PZL_DATA_W-1:0];
      sample_d_i_s1 <= mf_i;
      sample_a_q_s1 <= hist_q_s0[HIST_W-1-:PZL_DATA_W];
      sample_b_q_s1 <= hist_q_s0[2*PZL_DATA_W-1-:PZL_DATA_W];
      sample_c_q_s1 <= hist_q_s0[PZL_DATA_W-1:0];
      sample_d_q_s1 <= mf_q;
    end
  end

  // correction input register
  reg corr_push_valid;
  reg [SLOT_W-1:0] corr_push_slot;
  reg [PZL_STEP_W-1:0] corr_push_value;
  reg [PZL_SCNT_W-1:0] corr_push_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_push_valid <= 1'b0;
    end else begin
      corr_push_valid <= ted_corr_valid;
    end
  end

  always @(posedge clk) begin
    if (ted_corr_valid) begin
      corr_push_slot   <= ted_corr_slot;
      corr_push_value  <= ted_corr_value;
      corr_push_target <= ted_corr_target;
    end
  end

  // queue append
  wire [PZL_ITP_COUNT_W-1:0] push_count = queue_count[corr_push_slot];
  wire push_full = push_count == QUEUE_FULL;
  wire push_accept = corr_push_valid & ~push_full;
  wire [PZL_ITP_QUEUE_AW-1:0] push_tail =
      queue_head[corr_push_slot] + push_count[PZL_ITP_QUEUE_AW-1:0];
  wire [QUEUE_INDEX_W-1:0] push_index = {corr_push_slot, push_tail};
  wire [NUM_CARRIERS-1:0] push_select =
      push_accept ? (ONE_HOT_BASE << corr_push_slot) : {NUM_CARRIERS{1'b0}};

  always @(posedge clk) begin
    if (push_accept) begin
      queue_value[push_index]  <= corr_push_value;
      queue_target[push_index] <= corr_push_target;
    end
  end

  // queue head at the sample's count
  wire [QUEUE_INDEX_W-1:0] head_index_s1 = {slot_s1, queue_head[slot_s1]};
  wire [PZL_STEP_W-1:0] head_value_s1 = queue_value[head_index_s1];
  wire queue_nonempty_s1 = queue_count[slot_s1] != {PZL_ITP_COUNT_W{1'b0}};
  wire queue_hit_s1 =
      valid_s1 & ~first_s1 & queue_nonempty_s1 & (queue_target[head_index_s1] == scnt_s1);
  wire [PZL_STEP_W-1:0] corr_s1 =
      first_s1 ? {PZL_STEP_W{1'b0}} : (queue_hit_s1 ? head_value_s1 : corr_current[slot_s1]);
  wire [NUM_CARRIERS-1:0] pop_select =
      queue_hit_s1 ? (ONE_HOT_BASE << slot_s1) : {NUM_CARRIERS{1'b0}};
  wire [NUM_CARRIERS-1:0] clear_select =
      (valid_s1 & first_s1) ? (ONE_HOT_BASE << slot_s1) : {NUM_CARRIERS{1'b0}};

  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_head[carrier]   <= {PZL_ITP_QUEUE_AW{1'b0}};
          queue_count[carrier]  <= {PZL_ITP_COUNT_W{1'b0}};
          corr_current[carrier] <= {PZL_STEP_W{1'b0}};
        end else if (clear_select[carrier]) begin
          queue_head[carrier]   <= {PZL_ITP_QUEUE_AW{1'b0}};
          queue_count[carrier]  <= {PZL_ITP_COUNT_W{1'b0}};
          corr_current[carrier] <= {PZL_STEP_W{1'b0}};
        end else begin
          if (pop_select[carrier]) begin
            queue_head[carrier]   <= queue_head[carrier] + 1'b1;
            corr_current[carrier] <= head_value_s1;
          end
          if (push_select[carrier] && !pop_select[carrier]) begin
            queue_count[carrier] <= queue_count[carrier] + 1'b1;
          end else if (pop_select[carrier] && !push_select[carrier]) begin
            queue_count[carrier] <= queue_count[carrier] - 1'b1;
          end
        end
      end
    end
  endgenerate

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
  reg [PZL_ITP_FMU_W-1:0] mu_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
    end else begin
      valid_s2  <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      slot_s2 <= slot_s1;
      time_s2 <= time_s1;
      step_s2 <= active_step[slot_s1];
      corr_s2 <= corr_s1;
    end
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
  reg [PZL_ITP_HALF_W-1:0] corr_high_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3  <= 1'b0;
    end else begin
      valid_s3  <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      slot_s3      <= slot_s2;
      time_s3      <= time_s2;
      sum_low_s3   <= sum_low_s2;
      step_high_s3 <= step_s2[PZL_STEP_W-1:PZL_ITP_HALF_W];
      corr_high_s3 <= corr_s2[PZL_STEP_W-1:PZL_ITP_HALF_W];
    end
  end

  // high half and clamp of W to [1, 4)
  localparam SUM_HIGH_W = PZL_ITP_SUM_W - PZL_ITP_HALF_W;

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

  reg valid_s4;
  reg [SLOT_W-1:0] slot_s4;
  reg [PZL_STEP_W-1:0] time_s4;
  reg [PZL_STEP_W-1:0] width_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4  <= 1'b0;
    end else begin
      valid_s4  <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      slot_s4  <= slot_s3;
      time_s4  <= time_s3;
      width_s4 <= width_s3;
    end
  end

  // nco write-back, a disabled carrier keeps ticking
  wire tick_s4 = time_s4[PZL_STEP_W-1:PZL_MU_W] == {PZL_ITP_INT_W{1'b0}};
  wire [PZL_STEP_W-1:0] mu_minus_one_s4 = {{PZL_ITP_INT_W{1'b1}}, time_s4[PZL_MU_W-1:0]};
  wire [PZL_ITP_INT_W-1:0] time_int_s4 = time_s4[PZL_STEP_W-1:PZL_MU_W] - 1'b1;
  wire [PZL_STEP_W-1:0] time_next_s4 =
      tick_s4 ? (width_s4 + mu_minus_one_s4) : {time_int_s4, time_s4[PZL_MU_W-1:0]};

  wire [NUM_CARRIERS-1:0] write_select_s4 =
      valid_s4 ? (ONE_HOT_BASE << slot_s4) : {NUM_CARRIERS{1'b0}};

  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_time
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nco_time[carrier] <= PZL_ITP_T_FIRST;
        end else if (write_select_s4[carrier]) begin
          nco_time[carrier] <= time_next_s4;
        end
      end
    end
  endgenerate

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
