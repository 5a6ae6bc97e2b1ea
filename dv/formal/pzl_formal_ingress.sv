module pzl_formal_ingress (
    input wire         sample_valid,
    input wire [ 23:0] sample_data,
    input wire [  2:0] sample_slot,
    input wire [255:0] shadow_cfg,
    input wire [  7:0] direct_apply,
    input wire [ 31:0] agc,
    input wire         resync,
    input wire         align_hold,
    input wire         mark_valid,
    input wire [  2:0] mark_slot,
    input wire [  7:0] mark_target
);

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam [4:0] SINCE_MAX = 5'd31;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only
  reg                       s_axis_tvalid;
  reg [               23:0] s_axis_tdata;
  reg [         SLOT_W-1:0] s_axis_tuser;
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [   NUM_CARRIERS-1:0] ctx_direct_apply;
  reg [               31:0] ctx_agc;
  reg                       ctx_resync;
  reg                       ctx_align_hold;
  reg                       itp_mark_valid;
  reg [         SLOT_W-1:0] itp_mark_slot;
  reg [                7:0] itp_mark_target;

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

  pzl_ingress #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .ing_tready       (),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_agc          (ctx_agc),
      .ctx_resync       (ctx_resync),
      .ctx_align_hold   (ctx_align_hold),
      .itp_mark_valid   (itp_mark_valid),
      .itp_mark_slot    (itp_mark_slot),
      .itp_mark_target  (itp_mark_target),
      .ing_valid        (),
      .ing_slot         (),
      .ing_first        (),
      .ing_apply        (),
      .ing_scnt         (),
      .ing_i            (),
      .ing_q            (),
      .ing_gap_valid    (),
      .ing_gap_slot     (),
      .ing_slot_error   (),
      .ing_aligned      (),
      .ing_resync_busy  (),
      .ing_idle         (),
      .ing_applied_valid(),
      .ing_applied_slot (),
      .ing_active_enable(),
      .ing_agc_gain     ()
  );

  // slot processing and the count read-modify-write, seen inside the unit
  wire              process = u_ingress.ing_process_s0;
  wire [SLOT_W-1:0] process_slot = u_ingress.ing_slot_s0;
  wire              count_read = u_ingress.u_count.rd_en;
  wire [SLOT_W-1:0] count_read_slot = u_ingress.u_count.rd_addr;
  wire              count_write = u_ingress.u_count.wr_en;
  wire [SLOT_W-1:0] count_write_slot = u_ingress.u_count.wr_addr;
  wire              dropped = u_ingress.ing_carrier_on_s1 && !u_ingress.ing_token_s1;
  wire [SLOT_W-1:0] dropped_slot = u_ingress.ing_slot_s1;
  wire              aligned = u_ingress.ing_aligned_q;
  wire [SLOT_W-1:0] counter = u_ingress.ing_counter_q;
  wire [SLOT_W-1:0] stop_count = u_ingress.ing_stop_count_q;
  wire              token = u_ingress.ing_valid;
  wire [SLOT_W-1:0] token_slot = u_ingress.ing_slot;

  // a processed slot and its token in each stage up to the output
  wire [4:1]        stage_valid = {
    u_ingress.ing_token_s4, u_ingress.ing_token_s3, u_ingress.ing_token_s2, u_ingress.ing_process_s1
  };
  wire [SLOT_W-1:0] stage_slot   [1:4];

  assign stage_slot[1] = u_ingress.ing_slot_s1;
  assign stage_slot[2] = u_ingress.ing_slot_s2;
  assign stage_slot[3] = u_ingress.ing_slot_s3;
  assign stage_slot[4] = u_ingress.ing_slot_s4;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    reg [4:0] since = SINCE_MAX;
    reg [4:0] since_token = SINCE_MAX;
    reg       owed = 1'b0;

    wire [SLOT_W-1:0] distance = counter - 1'b1 - SLOT_W'(c);
    wire [       4:1] stage_since;

    // a slot in stage j was processed j cycles ago
    for (genvar stage = 1; stage <= 4; stage++) begin : g_stage
      assign stage_since[stage] = stage_valid[stage] && stage_slot[stage] == SLOT_W'(c) && since != 5'(stage);
    end

    // a read leaves the row owing its write-back, unless a marked disable drops the token
    always @(posedge clk) begin
      if (checking) begin
        if (process && process_slot == SLOT_W'(c)) since <= 5'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (token && token_slot == SLOT_W'(c)) since_token <= 5'd1;
        else if (since_token != SINCE_MAX) since_token <= since_token + 1'b1;

        if (count_read && count_read_slot == SLOT_W'(c)) owed <= 1'b1;
        else if (count_write && count_write_slot == SLOT_W'(c)) owed <= 1'b0;
        else if (dropped && dropped_slot == SLOT_W'(c)) owed <= 1'b0;
      end
    end

    always @* begin
      if (checking) begin
        if (process && process_slot == SLOT_W'(c)) pzl_formal_ing_slot_spacing: assert (since >= 5'(NUM_CARRIERS));
        if (count_read && count_read_slot == SLOT_W'(c)) pzl_formal_ing_count_rmw: assert (!owed);
        if (token && token_slot == SLOT_W'(c)) pzl_formal_ing_token_spacing: assert (since_token >= 5'(NUM_CARRIERS));

`ifndef SPEC_ONLY
        // strengthening invariants from the slot counter and the resync stop
        pzl_formal_ing_since_state: assert (aligned ? since >= 5'(distance) + 5'd1
                                                    : since >= 5'(NUM_CARRIERS + 1) - 5'(stop_count));
        pzl_formal_ing_owed_state: assert (!owed || since <= 5'd2);
        pzl_formal_ing_token_state: assert (6'(since_token) + 6'd4 >= 6'(since));
        pzl_formal_ing_stage_state: assert (stage_since == '0);
`endif
      end
    end
  end

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_ing_realign: cover (process && !aligned && g_carrier[0].since < SINCE_MAX);
      pzl_formal_cover_ing_rmw: cover (count_read && g_carrier[1].since == 5'(NUM_CARRIERS));
      pzl_formal_cover_ing_token: cover (token && token_slot == 3'd2 && g_carrier[2].since_token == 5'(NUM_CARRIERS));
    end
  end
`endif

endmodule
