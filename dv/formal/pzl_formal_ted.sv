module pzl_formal_ted (
    input wire         token_valid,
    input wire [  2:0] token_slot,
    input wire         token_first,
    input wire         token_apply,
    input wire         token_ontime,
    input wire [  7:0] token_count,
    input wire [ 31:0] token_data,
    input wire [255:0] shadow_cfg,
    input wire [255:0] shadow_tloop,
    input wire [191:0] shadow_tpull,
    input wire [255:0] shadow_step,
    input wire [  7:0] direct_apply,
    input wire [ 31:0] tlock,
    input wire [ 31:0] rho_min
);

  localparam NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = 3;
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam SAMPLE_SPACING = NUM_CARRIERS;
  localparam LAST = 31;
  localparam OUT = PZL_TED_SYM_LAT;
  localparam CORR = PZL_TED_CORR_LAT;
  localparam LOCK_FIRST = 3;
  localparam LOCK_STAGES = 9;
  localparam TOKEN_SLOT_LSB = 2 * PZL_DATA_W;
  localparam NORM_W = 1 + SLOT_W + 2 + 2 * PZL_DATA_W + PZL_SCNT_W + PZL_TED_GAINS_W + PZL_TPULL_W + PZL_TED_RATIO_W;
  localparam NORM_SLOT_MSB = NORM_W - 2;
  localparam [5:0] SINCE_MAX = 6'd63;

  // stage of a token, in cycles after its itp_valid, at which each array is read and written
  localparam LOCK_READ = 4;
  localparam LOCK_WRITE = 8;
  localparam PREV_READ = 21;
  localparam PREV_WRITE = 22;
  localparam INTEG_READ = 28;
  localparam INTEG_WRITE = 31;
  localparam TLOCK_READ = 8;
  localparam TLOCK_WRITE = 11;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only, the token
  // twice because its announcement comes one cycle ahead
  reg                                itp_pre_valid = 1'b0;
  reg [                  SLOT_W-1:0] itp_pre_slot;
  reg                                itp_valid = 1'b0;
  reg [                  SLOT_W-1:0] itp_slot;
  reg                                itp_first;
  reg                                itp_apply;
  reg                                itp_ontime;
  reg [              PZL_SCNT_W-1:0] itp_scnt;
  reg [                        31:0] itp_data;
  reg [         32*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [         32*NUM_CARRIERS-1:0] ctx_shadow_tloop;
  reg [PZL_TPULL_W*NUM_CARRIERS-1:0] ctx_shadow_tpull;
  reg [         32*NUM_CARRIERS-1:0] ctx_shadow_step;
  reg [            NUM_CARRIERS-1:0] ctx_direct_apply;
  reg [                        31:0] ctx_tlock;
  reg [                        31:0] ctx_rho_min;

  always @(posedge clk) begin
    itp_pre_valid    <= token_valid && rst_n;
    itp_pre_slot     <= token_slot;
    itp_valid        <= itp_pre_valid;
    itp_slot         <= itp_pre_slot;
    itp_first        <= token_first;
    itp_apply        <= token_apply;
    itp_ontime       <= token_ontime;
    itp_scnt         <= token_count;
    itp_data         <= token_data;
    ctx_shadow_cfg   <= shadow_cfg;
    ctx_shadow_tloop <= shadow_tloop;
    ctx_shadow_tpull <= shadow_tpull;
    ctx_shadow_step  <= shadow_step;
    ctx_direct_apply <= direct_apply;
    ctx_tlock        <= tlock;
    ctx_rho_min      <= rho_min;
  end

  wire              ted_valid;
  wire [SLOT_W-1:0] ted_slot;
  wire              ted_corr_valid;
  wire [SLOT_W-1:0] ted_corr_slot;

  pzl_ted #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ted (
      .clk              (clk),
      .rst_n            (rst_n),
      .itp_pre_valid    (itp_pre_valid),
      .itp_pre_slot     (itp_pre_slot),
      .itp_valid        (itp_valid),
      .itp_slot         (itp_slot),
      .itp_first        (itp_first),
      .itp_apply        (itp_apply),
      .itp_ontime       (itp_ontime),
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
      .ted_corr_value   (),
      .ted_corr_target  (),
      .ted_pre_valid    (),
      .ted_pre_slot     (),
      .ted_valid        (ted_valid),
      .ted_slot         (ted_slot),
      .ted_first        (),
      .ted_apply        (),
      .ted_i            (),
      .ted_q            (),
      .ted_tlock        (),
      .ted_applied_valid(),
      .ted_applied_slot (),
      .ted_lock         ()
  );

  // array ports
  wire              mid_read = u_ted.u_entry.u_mid_ram.rd_en;
  wire [SLOT_W-1:0] mid_read_slot = u_ted.u_entry.u_mid_ram.rd_addr;
  wire              mid_write = u_ted.u_entry.u_mid_ram.wr_en;
  wire [SLOT_W-1:0] mid_write_slot = u_ted.u_entry.u_mid_ram.wr_addr;
  wire              lock_read = u_ted.u_lock.u_lock_ram.rd_en;
  wire [SLOT_W-1:0] lock_read_slot = u_ted.u_lock.u_lock_ram.rd_addr;
  wire              lock_write = u_ted.u_lock.u_lock_ram.wr_en;
  wire [SLOT_W-1:0] lock_write_slot = u_ted.u_lock.u_lock_ram.wr_addr;
  wire              prev_read = u_ted.u_detect.u_prev_ram.rd_en;
  wire [SLOT_W-1:0] prev_read_slot = u_ted.u_detect.u_prev_ram.rd_addr;
  wire              prev_write = u_ted.u_detect.u_prev_ram.wr_en;
  wire [SLOT_W-1:0] prev_write_slot = u_ted.u_detect.u_prev_ram.wr_addr;
  wire              integ_read = u_ted.u_loop.u_integ_ram.rd_en;
  wire [SLOT_W-1:0] integ_read_slot = u_ted.u_loop.u_integ_ram.rd_addr;
  wire              integ_write = u_ted.u_loop.u_integ_ram.wr_en;
  wire [SLOT_W-1:0] integ_write_slot = u_ted.u_loop.u_integ_ram.wr_addr;

  // the lock bit is read at s7 and written at s10, where it is read again in the cycle of its write
  wire              tlock_read = u_ted.u_lock.valid_s7;
  wire [SLOT_W-1:0] tlock_read_slot = u_ted.u_lock.slot_s7;
  wire [NUM_CARRIERS-1:0] tlock_write = u_ted.u_lock.slot_select_s10;

  // the valid bits of PREV, read at s20 and set at s21
  wire                    known_read = u_ted.u_detect.valid_s20;
  wire [      SLOT_W-1:0] known_read_slot = u_ted.u_detect.slot_s20;
  wire [NUM_CARRIERS-1:0] known_set = u_ted.u_detect.prev_set_s21;

  // on-time tokens by cycles after itp_valid, along the normalizer, detector and loop
  wire [LAST:0] stage_valid;
  wire [SLOT_W-1:0] stage_slot[LAST+1];

  assign stage_valid[0] = itp_valid && itp_ontime;
  assign stage_slot[0] = itp_slot;
  assign stage_valid[1] = u_ted.u_entry.symbol_s0;
  assign stage_slot[1] = u_ted.u_entry.slot_s0;
  assign stage_valid[2] = u_ted.valid_s1;
  assign stage_slot[2] = u_ted.slot_s1;

  for (genvar stage = 3; stage <= 22; stage++) begin : g_norm
    assign stage_valid[stage] = u_ted.norm_valid[stage-3];
    assign stage_slot[stage] = u_ted.norm_data[stage-3][NORM_SLOT_MSB-:SLOT_W];
  end

  assign stage_valid[23] = u_ted.u_detect.valid_s22;
  assign stage_slot[23] = u_ted.u_detect.slot_s22;
  assign stage_valid[24] = u_ted.u_detect.valid_s23;
  assign stage_slot[24] = u_ted.u_detect.slot_s23;
  assign stage_valid[25] = u_ted.u_detect.valid_s24;
  assign stage_slot[25] = u_ted.u_detect.slot_s24;
  assign stage_valid[26] = u_ted.u_detect.valid_s25;
  assign stage_slot[26] = u_ted.u_detect.slot_s25;
  assign stage_valid[27] = u_ted.u_loop.valid_s26;
  assign stage_slot[27] = u_ted.u_loop.slot_s26;
  assign stage_valid[28] = u_ted.u_loop.valid_s27;
  assign stage_slot[28] = u_ted.u_loop.slot_s27;
  assign stage_valid[29] = u_ted.u_loop.valid_s28;
  assign stage_slot[29] = u_ted.u_loop.slot_s28;
  assign stage_valid[30] = u_ted.u_loop.valid_s29;
  assign stage_slot[30] = u_ted.u_loop.slot_s29;
  assign stage_valid[31] = u_ted.u_loop.valid_s30;
  assign stage_slot[31] = u_ted.u_loop.slot_s30;

  // the lock stages s2 to s11 carry the same tokens as the normalizer stages
  reg copy_ok;

  always @* begin
    copy_ok = 1'b1;
    for (int index = 0; index < LOCK_STAGES; index++) begin
      if (u_ted.u_lock.token_valid[index] != stage_valid[index+LOCK_FIRST]) copy_ok = 1'b0;
      if (stage_valid[index+LOCK_FIRST]
          && u_ted.u_lock.token_data[index][TOKEN_SLOT_LSB+:SLOT_W] != stage_slot[index+LOCK_FIRST]) begin
        copy_ok = 1'b0;
      end
    end
    if (ted_valid != stage_valid[OUT] || (ted_valid && ted_slot != stage_slot[OUT])) copy_ok = 1'b0;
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
    if (checking) begin
      pzl_formal_ted_pair_state: assert (pair_ok);
      pzl_formal_ted_copy_state: assert (copy_ok);
    end
  end
`endif

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    reg [5:0] since = SINCE_MAX;
    reg [5:0] since_sample = SINCE_MAX;
    reg [5:0] since_out = SINCE_MAX;
    reg [5:0] since_corr = SINCE_MAX;
    reg       mid_owed = 1'b0;
    reg       lock_owed = 1'b0;
    reg       prev_owed = 1'b0;
    reg       integ_owed = 1'b0;
    reg       tlock_owed = 1'b0;
    reg       known_owed = 1'b0;
`ifdef COVER
    reg [5:0] since_mid = SINCE_MAX;
`endif
    reg       stage_ok;
    reg       lock_held;
    reg       prev_held;
    reg       integ_held;
    reg       tlock_held;
    reg       flowing_out;
    reg       flowing_corr;
    wire      announced = itp_pre_valid && itp_pre_slot == SLOT_W'(c);
    wire      entering = itp_valid && itp_slot == SLOT_W'(c);
    wire      mid_held = u_ted.u_entry.valid_s0 && !u_ted.u_entry.ontime_s0
                         && u_ted.u_entry.slot_s0 == SLOT_W'(c);

    // a token in stage j entered j cycles ago and leaves at least 2N cycles after the carrier's last output
    always @* begin
      stage_ok     = 1'b1;
      lock_held    = 1'b0;
      prev_held    = 1'b0;
      integ_held   = 1'b0;
      tlock_held   = 1'b0;
      flowing_out  = 1'b0;
      flowing_corr = 1'b0;
      for (int stage = 0; stage <= LAST; stage++) begin
        if (stage_valid[stage] && stage_slot[stage] == SLOT_W'(c)) begin
          if (!((stage == 0 ? since >= 6'(SPACING) : (since == 6'(stage) || 7'(stage) >= 7'(since) + 7'(SPACING)))
                && (stage > OUT || 7'(since_out) + 7'(OUT - stage) >= 7'(SPACING))
                && (stage > CORR || 7'(since_corr) + 7'(CORR - stage) >= 7'(SPACING)))) begin
            stage_ok = 1'b0;
          end
          if (stage > LOCK_READ && stage <= LOCK_WRITE) lock_held = 1'b1;
          if (stage > PREV_READ && stage <= PREV_WRITE) prev_held = 1'b1;
          if (stage > INTEG_READ && stage <= INTEG_WRITE) integ_held = 1'b1;
          if (stage > TLOCK_READ && stage <= TLOCK_WRITE) tlock_held = 1'b1;
          if (stage <= OUT) flowing_out = 1'b1;
          if (stage <= CORR) flowing_corr = 1'b1;
        end
      end
      if (!flowing_out && 7'(since_out) + 7'(OUT) < 7'(since)) stage_ok = 1'b0;
      if (!flowing_corr && 7'(since_corr) + 7'(CORR) < 7'(since)) stage_ok = 1'b0;
    end

    always @(posedge clk) begin
      if (checking) begin
        if (stage_valid[0] && stage_slot[0] == SLOT_W'(c)) since <= 6'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (entering) since_sample <= 6'd1;
        else if (since_sample != SINCE_MAX) since_sample <= since_sample + 1'b1;

        if (ted_valid && ted_slot == SLOT_W'(c)) since_out <= 6'd1;
        else if (since_out != SINCE_MAX) since_out <= since_out + 1'b1;

        if (ted_corr_valid && ted_corr_slot == SLOT_W'(c)) since_corr <= 6'd1;
        else if (since_corr != SINCE_MAX) since_corr <= since_corr + 1'b1;

        // a mid interpolant owes its write from its itp_valid on
        if (entering && !itp_ontime) mid_owed <= 1'b1;
        else if (mid_write && mid_write_slot == SLOT_W'(c)) mid_owed <= 1'b0;

        if (lock_read && lock_read_slot == SLOT_W'(c)) lock_owed <= 1'b1;
        else if (lock_write && lock_write_slot == SLOT_W'(c)) lock_owed <= 1'b0;

        if (prev_read && prev_read_slot == SLOT_W'(c)) prev_owed <= 1'b1;
        else if (prev_write && prev_write_slot == SLOT_W'(c)) prev_owed <= 1'b0;

        if (integ_read && integ_read_slot == SLOT_W'(c)) integ_owed <= 1'b1;
        else if (integ_write && integ_write_slot == SLOT_W'(c)) integ_owed <= 1'b0;

        if (tlock_read && tlock_read_slot == SLOT_W'(c)) tlock_owed <= 1'b1;
        else if (tlock_write[c]) tlock_owed <= 1'b0;

        if (known_read && known_read_slot == SLOT_W'(c)) known_owed <= 1'b1;
        else if (known_set[c]) known_owed <= 1'b0;

`ifdef COVER
        if (mid_write && mid_write_slot == SLOT_W'(c)) since_mid <= 6'd1;
        else if (since_mid != SINCE_MAX) since_mid <= since_mid + 1'b1;
`endif
      end
    end

    // interpolants of one carrier are at least N cycles apart, as pzl_formal_itp_token_spacing
    // proves, and its on-time interpolants at least 2N
    always @* begin
      if (checking && announced) assume (since_sample >= 6'(SAMPLE_SPACING - 1) && !entering);
      if (checking && stage_valid[0] && stage_slot[0] == SLOT_W'(c)) assume (since >= 6'(SPACING));
    end

    always @* begin
      if (checking) begin
        if (mid_read && mid_read_slot == SLOT_W'(c)) pzl_formal_ted_mid_rmw: assert (!mid_owed);
        if (lock_read && lock_read_slot == SLOT_W'(c)) pzl_formal_ted_lock_rmw: assert (!lock_owed);
        if (prev_read && prev_read_slot == SLOT_W'(c)) pzl_formal_ted_prev_rmw: assert (!prev_owed);
        if (known_read && known_read_slot == SLOT_W'(c)) pzl_formal_ted_known_rmw: assert (!known_owed);
        if (integ_read && integ_read_slot == SLOT_W'(c)) pzl_formal_ted_integ_rmw: assert (!integ_owed);
        if (tlock_read && tlock_read_slot == SLOT_W'(c)) pzl_formal_ted_tlock_rmw: assert (!tlock_owed);
        if (ted_valid && ted_slot == SLOT_W'(c)) pzl_formal_ted_token_spacing: assert (since_out >= 6'(SPACING));
        if (ted_corr_valid && ted_corr_slot == SLOT_W'(c)) pzl_formal_ted_corr_spacing: assert (since_corr >= 6'(SPACING));
`ifndef SPEC_ONLY
        pzl_formal_ted_stage_state: assert (stage_ok);
        pzl_formal_ted_owed_state: assert (mid_owed == mid_held && lock_owed == lock_held && prev_owed == prev_held
                                           && known_owed == prev_held && integ_owed == integ_held
                                           && tlock_owed == tlock_held);
`endif
      end
    end
  end

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_ted_lock: cover (lock_read && lock_read_slot == 3'd1
                                        && stage_valid[LOCK_READ+SPACING] && stage_slot[LOCK_READ+SPACING] == 3'd1);
      pzl_formal_cover_ted_mid: cover (mid_read && mid_read_slot == 3'd3 && g_carrier[3].since_mid == 6'(SAMPLE_SPACING));
      pzl_formal_cover_ted_token: cover (ted_valid && ted_slot == 3'd2 && g_carrier[2].since_out == 6'(SPACING));
    end
  end
`endif

endmodule
