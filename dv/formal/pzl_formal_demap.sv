module pzl_formal_demap (
    input wire         token_valid,
    input wire [  2:0] token_slot,
    input wire         token_first,
    input wire         token_apply,
    input wire [ 33:0] token_data,
    input wire [255:0] shadow_cfg,
    input wire [383:0] shadow_apsk,
    input wire [  7:0] direct_apply,
    input wire [ 31:0] llr_scale,
    input wire [ 31:0] est
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam LAST = PZL_DMP_LAT - 1;
  localparam AVG_WRITE = PZL_DMP_AVG_WRITE_STAGE;
  localparam AMP_WRITE = PZL_DMP_AMP_STAGE;
  localparam HOLD_WRITE = PZL_DMP_HOLD_STAGE;
  localparam TOKEN_SLOT_LSB = 5;
  localparam [6:0] SINCE_MAX = 7'd127;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only
  reg                       cpr_valid = 1'b0;
  reg [         SLOT_W-1:0] cpr_slot;
  reg                       cpr_first;
  reg                       cpr_apply;
  reg [               33:0] cpr_data;
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [48*NUM_CARRIERS-1:0] ctx_shadow_apsk;
  reg [   NUM_CARRIERS-1:0] ctx_direct_apply;
  reg [               31:0] ctx_llr_scale;
  reg [               31:0] ctx_est;

  always @(posedge clk) begin
    cpr_valid        <= token_valid && rst_n;
    cpr_slot         <= token_slot;
    cpr_first        <= token_first;
    cpr_apply        <= token_apply;
    cpr_data         <= token_data;
    ctx_shadow_cfg   <= shadow_cfg;
    ctx_shadow_apsk  <= shadow_apsk;
    ctx_direct_apply <= direct_apply;
    ctx_llr_scale    <= llr_scale;
    ctx_est          <= est;
  end

  wire              dmp_valid;
  wire [SLOT_W-1:0] dmp_slot;

  pzl_demap #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_demap (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpr_pre_valid    (1'b0),
      .cpr_pre_slot     ({SLOT_W{1'b0}}),
      .cpr_valid        (cpr_valid),
      .cpr_slot         (cpr_slot),
      .cpr_first        (cpr_first),
      .cpr_apply        (cpr_apply),
      .cpr_i            (cpr_data[15:0]),
      .cpr_q            (cpr_data[31:16]),
      .cpr_tlock        (cpr_data[32]),
      .cpr_clock        (cpr_data[33]),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_apsk  (ctx_shadow_apsk),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_llr_scale    (ctx_llr_scale),
      .ctx_est          (ctx_est),
      .dmp_valid        (dmp_valid),
      .dmp_slot         (dmp_slot),
      .dmp_apply        (),
      .dmp_llr          (),
      .dmp_hard         (),
      .dmp_mod          (),
      .dmp_tlock        (),
      .dmp_clock        (),
      .dmp_applied_valid(),
      .dmp_applied_slot (),
      .dmp_esn0         ()
  );

  // the three word arrays that are read and written back
  wire              average_read = u_demap.u_avg.u_average_ram.rd_en;
  wire [SLOT_W-1:0] average_read_slot = u_demap.u_avg.u_average_ram.rd_addr;
  wire              average_write = u_demap.u_avg.u_average_ram.wr_en;
  wire [SLOT_W-1:0] average_write_slot = u_demap.u_avg.u_average_ram.wr_addr;
  wire              amp_read = u_demap.u_est.u_amp_ram.rd_en;
  wire [SLOT_W-1:0] amp_read_slot = u_demap.u_est.u_amp_ram.rd_addr;
  wire              amp_write = u_demap.u_est.u_amp_ram.wr_en;
  wire [SLOT_W-1:0] amp_write_slot = u_demap.u_est.u_amp_ram.wr_addr;
  wire              scale_read = u_demap.u_est.u_scale_ram.rd_en;
  wire [SLOT_W-1:0] scale_read_slot = u_demap.u_est.u_scale_ram.rd_addr;
  wire              scale_write = u_demap.u_est.u_scale_ram.wr_en;
  wire [SLOT_W-1:0] scale_write_slot = u_demap.u_est.u_scale_ram.wr_addr;

  // token stages d0 to d51
  wire [LAST:0] stage_valid;
  wire [SLOT_W-1:0] stage_slot[LAST+1];

  assign stage_valid[0] = u_demap.valid_d0;
  assign stage_slot[0] = u_demap.slot_d0;
  assign stage_valid[LAST] = u_demap.valid_q;
  assign stage_slot[LAST] = dmp_slot;

  for (genvar stage = 1; stage < LAST; stage++) begin : g_stage
    assign stage_valid[stage] = u_demap.valid_pipe[stage];
    assign stage_slot[stage] = u_demap.g_token[stage].data_q[TOKEN_SLOT_LSB+:SLOT_W];
  end

  // two tokens of one carrier in the pipeline are at least 2N stages apart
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

  wire pair_ok = pair_bad == '0;

  // copies of the token valid inside the average and estimate blocks
  wire copies_ok = u_demap.u_avg.valid_pipe == u_demap.valid_pipe[AVG_WRITE:1]
                   && u_demap.u_est.valid_pipe == u_demap.valid_pipe[HOLD_WRITE:1]
                   && (!stage_valid[AMP_WRITE] || u_demap.u_est.slot_d39 == stage_slot[AMP_WRITE])
                   && (!stage_valid[HOLD_WRITE] || u_demap.u_est.slot_d43 == stage_slot[HOLD_WRITE]);

`ifndef SPEC_ONLY
  always @* begin
    if (checking) begin
      pzl_formal_dmp_pair_state: assert (pair_ok);
      pzl_formal_dmp_copy_state: assert (copies_ok);
    end
  end
`endif

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    reg [6:0] since = SINCE_MAX;
    reg [6:0] since_out = SINCE_MAX;
    reg       average_owed = 1'b0;
    reg       amp_owed = 1'b0;
    reg       scale_owed = 1'b0;
    wire [LAST:0] here;
    wire [LAST:0] stage_bad;

    // a token in stage j entered j + 1 cycles ago and leaves at least 2N cycles after the carrier's last output
    for (genvar stage = 0; stage <= LAST; stage++) begin : g_stage
      assign here[stage] = stage_valid[stage] && stage_slot[stage] == SLOT_W'(c);
      assign stage_bad[stage] = here[stage]
                                && !((since == 7'(stage + 1) || 8'(stage + 1) >= 8'(since) + 8'(SPACING))
                                     && 8'(since_out) + 8'(LAST - stage) >= 8'(SPACING));
    end

    wire flowing = |here;
    wire stage_ok = stage_bad == '0 && (flowing || 8'(since_out) + 8'(LAST + 1) >= 8'(since));
    wire average_held = |here[AVG_WRITE:0];
    wire amp_held = here[AMP_WRITE];
    wire scale_held = here[HOLD_WRITE];

    always @(posedge clk) begin
      if (checking) begin
        if (cpr_valid && cpr_slot == SLOT_W'(c)) since <= 7'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (dmp_valid && dmp_slot == SLOT_W'(c)) since_out <= 7'd1;
        else if (since_out != SINCE_MAX) since_out <= since_out + 1'b1;

        if (average_read && average_read_slot == SLOT_W'(c)) average_owed <= 1'b1;
        else if (average_write && average_write_slot == SLOT_W'(c)) average_owed <= 1'b0;

        if (amp_read && amp_read_slot == SLOT_W'(c)) amp_owed <= 1'b1;
        else if (amp_write && amp_write_slot == SLOT_W'(c)) amp_owed <= 1'b0;

        if (scale_read && scale_read_slot == SLOT_W'(c)) scale_owed <= 1'b1;
        else if (scale_write && scale_write_slot == SLOT_W'(c)) scale_owed <= 1'b0;
      end
    end

    // symbols of one carrier are at least 2N cycles apart on the symbol path
    always @* begin
      if (checking && cpr_valid && cpr_slot == SLOT_W'(c)) assume (since >= 7'(SPACING));
    end

    always @* begin
      if (checking) begin
        if (average_read && average_read_slot == SLOT_W'(c)) pzl_formal_dmp_average_rmw: assert (!average_owed);
        if (amp_read && amp_read_slot == SLOT_W'(c)) pzl_formal_dmp_amp_rmw: assert (!amp_owed);
        if (scale_read && scale_read_slot == SLOT_W'(c)) pzl_formal_dmp_scale_rmw: assert (!scale_owed);
        if (dmp_valid && dmp_slot == SLOT_W'(c)) pzl_formal_dmp_token_spacing: assert (since_out >= 7'(SPACING));
`ifndef SPEC_ONLY
        pzl_formal_dmp_stage_state: assert (stage_ok);
        pzl_formal_dmp_owed_state: assert (average_owed == average_held && amp_owed == amp_held
                                           && scale_owed == scale_held);
`endif
      end
    end
  end

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_dmp_rmw: cover (average_read && average_read_slot == 3'd1
                                       && g_carrier[1].since == 7'(SPACING));
    end
  end
`endif

endmodule
