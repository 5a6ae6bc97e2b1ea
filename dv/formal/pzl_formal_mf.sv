module pzl_formal_mf (
    input wire         token_valid,
    input wire [  2:0] token_slot,
    input wire         token_first,
    input wire         token_apply,
    input wire [  7:0] token_count,
    input wire [ 23:0] token_data,
    input wire [255:0] shadow_cfg,
    input wire [  7:0] direct_apply,
    input wire         coef_write,
    input wire [  2:0] coef_set,
    input wire [  4:0] coef_index,
    input wire [ 15:0] coef_data
);

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam LATENCY = 12;
  localparam [4:0] SINCE_MAX = 5'd31;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only
  reg                       ing_valid;
  reg [         SLOT_W-1:0] ing_slot;
  reg                       ing_first;
  reg                       ing_apply;
  reg [                7:0] ing_scnt;
  reg [               23:0] ing_data;
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [   NUM_CARRIERS-1:0] ctx_direct_apply;
  reg                       ctx_coef_wr_valid;
  reg [                2:0] ctx_coef_wr_set;
  reg [                4:0] ctx_coef_wr_index;
  reg [               15:0] ctx_coef_wr_data;

  always @(posedge clk) begin
    ing_valid         <= token_valid;
    ing_slot          <= token_slot;
    ing_first         <= token_first;
    ing_apply         <= token_apply;
    ing_scnt          <= token_count;
    ing_data          <= token_data;
    ctx_shadow_cfg    <= shadow_cfg;
    ctx_direct_apply  <= direct_apply;
    ctx_coef_wr_valid <= coef_write;
    ctx_coef_wr_set   <= coef_set;
    ctx_coef_wr_index <= coef_index;
    ctx_coef_wr_data  <= coef_data;
  end

  wire              mf_valid;
  wire [SLOT_W-1:0] mf_slot;

  pzl_mf #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_mf (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_valid        (ing_valid),
      .ing_slot         (ing_slot),
      .ing_first        (ing_first),
      .ing_apply        (ing_apply),
      .ing_scnt         (ing_scnt),
      .ing_i            (ing_data[11:0]),
      .ing_q            (ing_data[23:12]),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_coef_wr_valid(ctx_coef_wr_valid),
      .ctx_coef_wr_set  (ctx_coef_wr_set),
      .ctx_coef_wr_index(ctx_coef_wr_index),
      .ctx_coef_wr_data (ctx_coef_wr_data),
      .ctx_coef_rd_set  (3'd0),
      .ctx_coef_rd_index(5'd0),
      .mf_coef_rd_data  (),
      .mf_pre_valid     (),
      .mf_pre_slot      (),
      .mf_valid         (mf_valid),
      .mf_slot          (mf_slot),
      .mf_first         (),
      .mf_scnt          (),
      .mf_i             (),
      .mf_q             (),
      .mf_applied_valid (),
      .mf_applied_slot  (),
      .mf_active_set    ()
  );

  wire                       history_read = u_mf.u_history.rd_en;
  wire [         SLOT_W-1:0] history_read_slot = u_mf.u_history.rd_addr;
  wire                       history_write = u_mf.u_history.wr_en;
  wire [         SLOT_W-1:0] history_write_slot = u_mf.u_history.wr_addr;
  wire [       LATENCY:1]    stage_valid = u_mf.mf_valid_q;
  wire [SLOT_W*LATENCY-1:0]  stage_slot = u_mf.mf_slot_q;

  // two tokens of one carrier in the pipeline are at least N stages apart
  wire [LATENCY:1] stage_close;

  for (genvar later = 2; later <= LATENCY; later++) begin : g_later
    wire [later-1:1] close;

    for (genvar earlier = 1; earlier < later; earlier++) begin : g_earlier
      assign close[earlier] = stage_valid[later] && stage_valid[earlier] && later - earlier < NUM_CARRIERS
                              && stage_slot[SLOT_W*(later-1)+:SLOT_W] == stage_slot[SLOT_W*(earlier-1)+:SLOT_W];
    end

    assign stage_close[later] = |close;
  end

  assign stage_close[1] = 1'b0;

`ifndef SPEC_ONLY
  always @* begin
    if (checking) pzl_formal_mf_pair_state: assert (stage_close == '0);
  end
`endif

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    reg [4:0] since = SINCE_MAX;
    reg [4:0] since_out = SINCE_MAX;
    reg       owed = 1'b0;
    wire [LATENCY:1] stage_since;

    // a token in stage j entered j cycles ago and leaves at least N cycles after the carrier's last output
    for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_stage
      wire here = stage_valid[stage] && stage_slot[SLOT_W*(stage-1)+:SLOT_W] == SLOT_W'(c);

      assign stage_since[stage] = here && !((since == 5'(stage) || 6'(stage) >= 6'(since) + 6'(NUM_CARRIERS))
                                            && 6'(since_out) + 6'(LATENCY - stage) >= 6'(NUM_CARRIERS));
    end

    always @(posedge clk) begin
      if (checking) begin
        if (ing_valid && ing_slot == SLOT_W'(c)) since <= 5'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (mf_valid && mf_slot == SLOT_W'(c)) since_out <= 5'd1;
        else if (since_out != SINCE_MAX) since_out <= since_out + 1'b1;

        if (history_read && history_read_slot == SLOT_W'(c)) owed <= 1'b1;
        else if (history_write && history_write_slot == SLOT_W'(c)) owed <= 1'b0;
      end
    end

    // input spacing, proved at the ingress output by pzl_formal_ing_token_spacing
    always @* begin
      if (checking && ing_valid && ing_slot == SLOT_W'(c)) assume (since >= 5'(NUM_CARRIERS));
    end

    always @* begin
      if (checking) begin
        if (history_read && history_read_slot == SLOT_W'(c)) pzl_formal_mf_history_rmw: assert (!owed);
        if (mf_valid && mf_slot == SLOT_W'(c)) pzl_formal_mf_token_spacing: assert (since_out >= 5'(NUM_CARRIERS));
`ifndef SPEC_ONLY
        pzl_formal_mf_stage_state: assert (stage_since == '0);
        pzl_formal_mf_owed_state: assert (!owed || since <= 5'd2);
`endif
      end
    end
  end

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_mf_rmw: cover (history_read && history_read_slot == 3'd1
                                      && g_carrier[1].since == 5'(NUM_CARRIERS));
      pzl_formal_cover_mf_token: cover (mf_valid && mf_slot == 3'd2 && g_carrier[2].since_out == 5'(NUM_CARRIERS));
    end
  end
`endif

endmodule
