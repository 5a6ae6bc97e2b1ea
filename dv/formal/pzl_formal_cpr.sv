module pzl_formal_cpr (
    input wire         token_valid,
    input wire [  2:0] token_slot,
    input wire         token_first,
    input wire         token_apply,
    input wire [ 32:0] token_data,
    input wire [255:0] shadow_cfg,
    input wire [255:0] shadow_cloop,
    input wire [255:0] shadow_cacq,
    input wire [383:0] shadow_apsk,
    input wire [  7:0] direct_apply,
    input wire [ 31:0] clock_cfg
);

  `include "pzl_defs.vh"
  `include "pzl_cpr_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam LAST = PZL_CPR_READBACK_STAGE;
  localparam OUT = PZL_CPR_OUT_STAGE;
  localparam WRITE = PZL_CPR_WRITE_STAGE;
  localparam TOKEN_SLOT_LSB = 3;
  localparam [5:0] SINCE_MAX = 6'd63;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only, the token
  // twice because its announcement comes one cycle ahead
  reg                       ted_pre_valid = 1'b0;
  reg [         SLOT_W-1:0] ted_pre_slot;
  reg                       ted_valid = 1'b0;
  reg [         SLOT_W-1:0] ted_slot;
  reg                       ted_first;
  reg                       ted_apply;
  reg [               32:0] ted_data;
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cloop;
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cacq;
  reg [48*NUM_CARRIERS-1:0] ctx_shadow_apsk;
  reg [   NUM_CARRIERS-1:0] ctx_direct_apply;
  reg [               31:0] ctx_clock;

  always @(posedge clk) begin
    ted_pre_valid    <= token_valid && rst_n;
    ted_pre_slot     <= token_slot;
    ted_valid        <= ted_pre_valid;
    ted_slot         <= ted_pre_slot;
    ted_first        <= token_first;
    ted_apply        <= token_apply;
    ted_data         <= token_data;
    ctx_shadow_cfg   <= shadow_cfg;
    ctx_shadow_cloop <= shadow_cloop;
    ctx_shadow_cacq  <= shadow_cacq;
    ctx_shadow_apsk  <= shadow_apsk;
    ctx_direct_apply <= direct_apply;
    ctx_clock        <= clock_cfg;
  end

  wire              cpr_valid;
  wire [SLOT_W-1:0] cpr_slot;

  pzl_cpr #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_cpr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ted_pre_valid    (ted_pre_valid),
      .ted_pre_slot     (ted_pre_slot),
      .ted_valid        (ted_valid),
      .ted_slot         (ted_slot),
      .ted_first        (ted_first),
      .ted_apply        (ted_apply),
      .ted_i            (ted_data[15:0]),
      .ted_q            (ted_data[31:16]),
      .ted_tlock        (ted_data[32]),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_cloop (ctx_shadow_cloop),
      .ctx_shadow_cacq  (ctx_shadow_cacq),
      .ctx_shadow_apsk  (ctx_shadow_apsk),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_clock        (ctx_clock),
      .cpr_pre_valid    (),
      .cpr_pre_slot     (),
      .cpr_valid        (cpr_valid),
      .cpr_slot         (cpr_slot),
      .cpr_first        (),
      .cpr_apply        (),
      .cpr_i            (),
      .cpr_q            (),
      .cpr_tlock        (),
      .cpr_clock        (),
      .cpr_applied_valid(),
      .cpr_applied_slot (),
      .cpr_lock         (),
      .cpr_acquiring    (),
      .cpr_freq         ()
  );

  // the loop context, read one cycle ahead of the token and written back in s14
  wire              context_read = u_cpr.u_loop.u_context.rd_en;
  wire [SLOT_W-1:0] context_read_slot = u_cpr.u_loop.u_context.rd_addr;
  wire              context_write = u_cpr.u_loop.u_context.wr_en;
  wire [SLOT_W-1:0] context_write_slot = u_cpr.u_loop.u_context.wr_addr;

  // token stages s0 to s15
  wire [LAST:0] stage_valid;
  wire [SLOT_W-1:0] stage_slot[LAST+1];

  assign stage_valid[0] = ted_valid;
  assign stage_slot[0] = ted_slot;
  assign stage_valid[1] = u_cpr.valid_s1;
  assign stage_slot[1] = u_cpr.token_s1[TOKEN_SLOT_LSB+:SLOT_W];

  for (genvar stage = 2; stage <= LAST; stage++) begin : g_stage
    assign stage_valid[stage] = u_cpr.valid_pipe[stage];
    if (stage <= OUT) begin : g_token
      assign stage_slot[stage] = u_cpr.g_token[stage].token_q[TOKEN_SLOT_LSB+:SLOT_W];
    end else begin : g_slot
      assign stage_slot[stage] = u_cpr.g_slot[stage].slot_q;
    end
  end

  // two tokens of one carrier in the pipeline are at least 2N stages apart
  reg pair_ok;

  always @* begin
    pair_ok = 1'b1;
    for (int later = 1; later <= LAST; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        if (stage_valid[later] && stage_valid[earlier] && later - earlier < SPACING
            && stage_slot[later] == stage_slot[earlier]) begin
          pair_ok = 1'b0;
        end
      end
    end
  end

`ifndef SPEC_ONLY
  always @* begin
    if (checking) pzl_formal_cpr_pair_state: assert (pair_ok);
  end
`endif

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    reg [5:0] since = SINCE_MAX;
    reg [5:0] since_out = SINCE_MAX;
    reg       context_owed = 1'b0;
    reg       stage_ok;
    reg       context_held;
    reg       flowing;
    wire      announced = ted_pre_valid && ted_pre_slot == SLOT_W'(c);

    // a token in stage j entered j cycles ago and leaves at least 2N cycles after the carrier's last output
    always @* begin
      stage_ok     = 1'b1;
      context_held = 1'b0;
      flowing      = 1'b0;
      for (int stage = 0; stage <= LAST; stage++) begin
        if (stage_valid[stage] && stage_slot[stage] == SLOT_W'(c)) begin
          if (!((stage == 0 ? since >= 6'(SPACING) : (since == 6'(stage) || 7'(stage) >= 7'(since) + 7'(SPACING)))
                && (stage > OUT || 7'(since_out) + 7'(OUT - stage) >= 7'(SPACING)))) begin
            stage_ok = 1'b0;
          end
          if (stage <= WRITE) context_held = 1'b1;
          if (stage <= OUT) flowing = 1'b1;
        end
      end
      if (!flowing && 7'(since_out) + 7'(OUT) < 7'(since)) stage_ok = 1'b0;
      if (announced && 7'(since_out) + 7'(OUT + 1) < 7'(SPACING)) stage_ok = 1'b0;
    end

    always @(posedge clk) begin
      if (checking) begin
        if (ted_valid && ted_slot == SLOT_W'(c)) since <= 6'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (cpr_valid && cpr_slot == SLOT_W'(c)) since_out <= 6'd1;
        else if (since_out != SINCE_MAX) since_out <= since_out + 1'b1;

        if (context_read && context_read_slot == SLOT_W'(c)) context_owed <= 1'b1;
        else if (context_write && context_write_slot == SLOT_W'(c)) context_owed <= 1'b0;
      end
    end

    // symbols of one carrier are at least 2N cycles apart on the symbol path
    always @* begin
      if (checking && announced) assume (since >= 6'(SPACING - 1) && !(ted_valid && ted_slot == SLOT_W'(c)));
    end

    always @* begin
      if (checking) begin
        if (context_read && context_read_slot == SLOT_W'(c)) pzl_formal_cpr_context_rmw: assert (!context_owed);
        if (cpr_valid && cpr_slot == SLOT_W'(c)) pzl_formal_cpr_token_spacing: assert (since_out >= 6'(SPACING));
`ifndef SPEC_ONLY
        pzl_formal_cpr_stage_state: assert (stage_ok);
        pzl_formal_cpr_owed_state: assert (context_owed == context_held);
`endif
      end
    end
  end

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_cpr_rmw: cover (context_read && context_read_slot == 3'd1
                                       && g_carrier[1].since == 6'(SPACING - 1));
      pzl_formal_cover_cpr_token: cover (cpr_valid && cpr_slot == 3'd2 && g_carrier[2].since_out == 6'(SPACING));
    end
  end
`endif

endmodule
