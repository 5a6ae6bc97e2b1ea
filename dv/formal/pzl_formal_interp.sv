module pzl_formal_interp (
    input wire         token_valid,
    input wire [  2:0] token_slot,
    input wire         token_first,
    input wire [  7:0] token_count,
    input wire [ 23:0] token_data,
    input wire [255:0] shadow_cfg,
    input wire [255:0] shadow_step,
    input wire [  7:0] mark_pending,
    input wire [  7:0] direct_apply,
    input wire         corr_valid,
    input wire [  2:0] corr_slot,
    input wire [ 31:0] corr_value,
    input wire [  7:0] corr_target
);

  localparam NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  localparam SLOT_W = 3;
  localparam SPACING = NUM_CARRIERS;
  localparam LAST = PZL_ITP_LAT;
  localparam WRITE = 4;
  localparam TOKEN_SLOT_LSB = PZL_SCNT_W;
  localparam [5:0] SINCE_MAX = 6'd63;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only, the token
  // twice because its announcement comes one cycle ahead
  reg                           mf_pre_valid = 1'b0;
  reg [             SLOT_W-1:0] mf_pre_slot;
  reg                           mf_valid = 1'b0;
  reg [             SLOT_W-1:0] mf_slot;
  reg                           mf_first;
  reg [         PZL_SCNT_W-1:0] mf_scnt;
  reg [                   23:0] mf_data;
  reg [     32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [PZL_STEP_W*NUM_CARRIERS-1:0] ctx_shadow_step;
  reg [        NUM_CARRIERS-1:0] ctx_mark_pending;
  reg [        NUM_CARRIERS-1:0] ctx_direct_apply;
  reg                           ted_corr_valid;
  reg [             SLOT_W-1:0] ted_corr_slot;
  reg [         PZL_STEP_W-1:0] ted_corr_value;
  reg [         PZL_SCNT_W-1:0] ted_corr_target;

  always @(posedge clk) begin
    mf_pre_valid     <= token_valid && rst_n;
    mf_pre_slot      <= token_slot;
    mf_valid         <= mf_pre_valid;
    mf_slot          <= mf_pre_slot;
    mf_first         <= token_first;
    mf_scnt          <= token_count[PZL_SCNT_W-1:0];
    mf_data          <= token_data;
    ctx_shadow_cfg   <= shadow_cfg;
    ctx_shadow_step  <= shadow_step[PZL_STEP_W*NUM_CARRIERS-1:0];
    ctx_mark_pending <= mark_pending;
    ctx_direct_apply <= direct_apply;
    ted_corr_valid   <= corr_valid;
    ted_corr_slot    <= corr_slot;
    ted_corr_value   <= corr_value[PZL_STEP_W-1:0];
    ted_corr_target  <= corr_target[PZL_SCNT_W-1:0];
  end

  wire              itp_valid;
  wire [SLOT_W-1:0] itp_slot;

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
      .mf_i             (mf_data[11:0]),
      .mf_q             (mf_data[23:12]),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_step  (ctx_shadow_step),
      .ctx_mark_pending (ctx_mark_pending),
      .ctx_direct_apply (ctx_direct_apply),
      .ted_corr_valid   (ted_corr_valid),
      .ted_corr_slot    (ted_corr_slot),
      .ted_corr_value   (ted_corr_value),
      .ted_corr_target  (ted_corr_target),
      .itp_pre_valid    (),
      .itp_pre_slot     (),
      .itp_valid        (itp_valid),
      .itp_slot         (itp_slot),
      .itp_first        (),
      .itp_apply        (),
      .itp_ontime       (),
      .itp_scnt         (),
      .itp_i            (),
      .itp_q            (),
      .itp_mark_valid   (),
      .itp_mark_slot    (),
      .itp_mark_target  (),
      .itp_applied_valid(),
      .itp_applied_slot ()
  );

  // the timing context, read one cycle ahead of the sample and written back in s4
  wire              context_read = u_itp.u_context.rd_en;
  wire [SLOT_W-1:0] context_read_slot = u_itp.u_context.rd_addr;
  wire              context_write = u_itp.u_context.wr_en;
  wire [SLOT_W-1:0] context_write_slot = u_itp.u_context.wr_addr;

  // every sample to s4, then the strobed ones to s10
  wire [LAST:0] stage_valid;
  wire [SLOT_W-1:0] stage_slot[LAST+1];

  assign stage_valid[0] = mf_valid;
  assign stage_slot[0] = mf_slot;
  assign stage_valid[1] = u_itp.valid_s1;
  assign stage_slot[1] = u_itp.slot_s1;
  assign stage_valid[2] = u_itp.valid_s2;
  assign stage_slot[2] = u_itp.slot_s2;
  assign stage_valid[3] = u_itp.valid_s3;
  assign stage_slot[3] = u_itp.slot_s3;
  assign stage_valid[4] = u_itp.valid_s4;
  assign stage_slot[4] = u_itp.slot_s4;

  for (genvar stage = WRITE + 1; stage <= LAST; stage++) begin : g_stage
    assign stage_valid[stage] = u_itp.strobe_pipe[stage];
    assign stage_slot[stage] = u_itp.token_pipe[stage][TOKEN_SLOT_LSB+:SLOT_W];
  end

  // the strobed samples of s1 to s4 are among the samples of those stages
  wire [WRITE:1] strobe_bad;

  assign strobe_bad[1] = u_itp.strobe_s1 && !(u_itp.valid_s1
                         && u_itp.token_s1[TOKEN_SLOT_LSB+:SLOT_W] == u_itp.slot_s1);

  for (genvar stage = 2; stage <= WRITE; stage++) begin : g_strobe
    assign strobe_bad[stage] = u_itp.strobe_pipe[stage] && !(stage_valid[stage]
                               && u_itp.token_pipe[stage][TOKEN_SLOT_LSB+:SLOT_W] == stage_slot[stage]);
  end

  // two samples of one carrier in the pipeline are at least N stages apart
  wire [LAST:0] pair_bad;

  assign pair_bad[0] = 1'b0;

  for (genvar later = 1; later <= LAST; later++) begin : g_later
    wire [later-1:0] close;

    for (genvar earlier = 0; earlier < later; earlier++) begin : g_earlier
      if (later - earlier < SPACING) begin : g_near
        assign close[earlier] = stage_valid[later] && stage_valid[earlier]
                                && stage_slot[later] == stage_slot[earlier];
      end else begin : g_far
        assign close[earlier] = 1'b0;
      end
    end

    assign pair_bad[later] = |close;
  end

`ifndef SPEC_ONLY
  always @* begin
    if (checking) begin
      pzl_formal_itp_pair_state: assert (pair_bad == '0);
      pzl_formal_itp_strobe_state: assert (strobe_bad == '0);
    end
  end
`endif

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    reg [5:0] since = SINCE_MAX;
    reg [5:0] since_out = SINCE_MAX;
    reg       context_owed = 1'b0;
    wire      announced = mf_pre_valid && mf_pre_slot == SLOT_W'(c);
    wire [LAST:0] here;
    wire [LAST:0] stage_bad;

    // a sample in stage j entered j cycles ago, and one past s4 leaves at least N cycles after the carrier's last output
    for (genvar stage = 0; stage <= LAST; stage++) begin : g_stage
      assign here[stage] = stage_valid[stage] && stage_slot[stage] == SLOT_W'(c);
      if (stage == 0) begin : g_input
        assign stage_bad[stage] = here[stage] && since < 6'(SPACING);
      end else begin : g_inner
        assign stage_bad[stage] = here[stage]
                                  && !((since == 6'(stage) || 7'(stage) >= 7'(since) + 7'(SPACING))
                                       && 7'(since_out) + 7'(LAST - stage) >= 7'(SPACING));
      end
    end

    wire flowing = |here;
    wire stage_ok = stage_bad == '0 && (flowing || 7'(since_out) + 7'(LAST) >= 7'(since))
                    && (!announced || 7'(since_out) + 7'(LAST + 1) >= 7'(SPACING));
    wire context_held = |here[WRITE:0];

    always @(posedge clk) begin
      if (checking) begin
        if (mf_valid && mf_slot == SLOT_W'(c)) since <= 6'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (itp_valid && itp_slot == SLOT_W'(c)) since_out <= 6'd1;
        else if (since_out != SINCE_MAX) since_out <= since_out + 1'b1;

        if (context_read && context_read_slot == SLOT_W'(c)) context_owed <= 1'b1;
        else if (context_write && context_write_slot == SLOT_W'(c)) context_owed <= 1'b0;
      end
    end

    // matched filter tokens of one carrier are at least N cycles apart, as pzl_formal_mf_token_spacing proves
    always @* begin
      if (checking && announced) assume (since >= 6'(SPACING - 1) && !(mf_valid && mf_slot == SLOT_W'(c)));
    end

    always @* begin
      if (checking) begin
        if (context_read && context_read_slot == SLOT_W'(c)) pzl_formal_itp_context_rmw: assert (!context_owed);
        if (itp_valid && itp_slot == SLOT_W'(c)) pzl_formal_itp_token_spacing: assert (since_out >= 6'(SPACING));
`ifndef SPEC_ONLY
        pzl_formal_itp_stage_state: assert (stage_ok);
        pzl_formal_itp_owed_state: assert (context_owed == context_held);
`endif
      end
    end
  end

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_itp_rmw: cover (context_read && context_read_slot == 3'd1
                                       && g_carrier[1].since == 6'(SPACING - 1));
      pzl_formal_cover_itp_token: cover (itp_valid && itp_slot == 3'd2 && g_carrier[2].since_out == 6'(SPACING));
    end
  end
`endif

endmodule
