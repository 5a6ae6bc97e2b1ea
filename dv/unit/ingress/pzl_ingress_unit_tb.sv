module pzl_ingress_unit_tb;

  parameter NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_ingress_defs.vh"
  `include "pzl_unit_defaults.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam CFG_W = 32;
  localparam K_A = PZL_MARK_LEAD / NUM_CARRIERS + 1;
  localparam HOLD_CYCLES = 3;
  localparam RESET_CYCLES = 3;
  localparam SAMPLE_MAX = (1 << (PZL_IQ_W - 1)) - 1;
  localparam SAMPLE_MIN = -(1 << (PZL_IQ_W - 1));
  localparam REF_MAX = (1 << PZL_AGC_REF_W) - 1;
  localparam RATE_MAX = (1 << PZL_AGC_RATE_W) - 1;
  localparam SCNT_MOD = 1 << PZL_SCNT_W;

  // stimulus state of a carrier
  localparam CARRIER_OFF = 0;
  localparam CARRIER_ON = 1;
  localparam CARRIER_WAIT_TOKEN = 2;
  localparam CARRIER_MARK_DUE = 3;
  localparam CARRIER_ARMED = 4;

  // direct apply aim of a disabled carrier
  localparam AIM_NONE = 0;
  localparam AIM_NOW = 1;
  localparam AIM_SLOT_NEXT = 2;
  localparam AIM_SLOT_NOW = 3;

  // stimulus phases
  localparam PHASE_NORMAL = 0;
  localparam PHASE_PUMP_DOWN = 1;
  localparam PHASE_PUMP_UP = 2;
  localparam PHASE_ERRORS = 3;
  localparam PHASE_RANDOM_AGC = 4;
  localparam NUM_PHASES = 5;
  localparam PHASE_SAMPLES = 400;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  reg s_axis_tvalid = 1'b0;
  reg [PZL_TDATA_W-1:0] s_axis_tdata = '0;
  reg [SLOT_W-1:0] s_axis_tuser = '0;
  reg [CFG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg = '0;
  reg [NUM_CARRIERS-1:0] ctx_direct_apply = '0;
  reg [31:0] ctx_agc = PZL_AGC_RESET;
  reg ctx_resync = 1'b0;
  reg ctx_align_hold = 1'b0;
  reg itp_mark_valid = 1'b0;
  reg [SLOT_W-1:0] itp_mark_slot = '0;
  reg [PZL_SCNT_W-1:0] itp_mark_target = '0;

  wire ing_tready;
  wire ing_valid;
  wire [SLOT_W-1:0] ing_slot;
  wire ing_first;
  wire ing_apply;
  wire [PZL_SCNT_W-1:0] ing_scnt;
  wire [PZL_IQ_W-1:0] ing_i;
  wire [PZL_IQ_W-1:0] ing_q;
  wire ing_gap_valid;
  wire [SLOT_W-1:0] ing_gap_slot;
  wire ing_slot_error;
  wire ing_aligned;
  wire ing_resync_busy;
  wire ing_idle;
  wire ing_applied_valid;
  wire [SLOT_W-1:0] ing_applied_slot;
  wire [NUM_CARRIERS-1:0] ing_active_enable;
  wire [PZL_ING_GAIN_W*NUM_CARRIERS-1:0] ing_agc_gain;

  pzl_ingress #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .ing_tready       (ing_tready),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_agc          (ctx_agc),
      .ctx_resync       (ctx_resync),
      .ctx_align_hold   (ctx_align_hold),
      .itp_mark_valid   (itp_mark_valid),
      .itp_mark_slot    (itp_mark_slot),
      .itp_mark_target  (itp_mark_target),
      .ing_valid        (ing_valid),
      .ing_slot         (ing_slot),
      .ing_first        (ing_first),
      .ing_apply        (ing_apply),
      .ing_scnt         (ing_scnt),
      .ing_i            (ing_i),
      .ing_q            (ing_q),
      .ing_gap_valid    (ing_gap_valid),
      .ing_gap_slot     (ing_gap_slot),
      .ing_slot_error   (ing_slot_error),
      .ing_aligned      (ing_aligned),
      .ing_resync_busy  (ing_resync_busy),
      .ing_idle         (ing_idle),
      .ing_applied_valid(ing_applied_valid),
      .ing_applied_slot (ing_applied_slot),
      .ing_active_enable(ing_active_enable),
      .ing_agc_gain     (ing_agc_gain)
  );

  integer log_file;
  integer cycle = 0;
  reg logging = 1'b0;

  // outputs of the last cycle, for the stimulus
  reg seen_valid = 1'b0;
  reg [SLOT_W-1:0] seen_slot = '0;
  reg [PZL_SCNT_W-1:0] seen_scnt = '0;
  reg seen_applied_valid = 1'b0;
  reg [SLOT_W-1:0] seen_applied_slot = '0;
  reg seen_aligned = 1'b0;

  reg [NUM_CARRIERS-1:0] shadow_enable;

  always @(*) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      shadow_enable[c] = ctx_shadow_cfg[c*CFG_W+PZL_CFG_ENABLE_BIT];
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // every input and output, sampled in the middle of the cycle
  always @(negedge clk) begin
    if (logging) begin
      $fdisplay(log_file,
                "C %0d %0d %0d %h %0d %0d %0d %0d %0d %0d %h %h %h %0d %0d %0d %0d %0d %0d %h %h %0d %0d %0d %0d %0d %0d %0d %0d %h %h",
                cycle, rst_n, s_axis_tvalid, s_axis_tdata, s_axis_tuser, ctx_resync,
                ctx_align_hold, itp_mark_valid, itp_mark_slot, itp_mark_target, ctx_agc,
                ctx_direct_apply, shadow_enable, ing_tready, ing_valid, ing_slot, ing_first,
                ing_apply, ing_scnt, ing_i, ing_q, ing_gap_valid, ing_gap_slot,
                ing_slot_error, ing_aligned, ing_resync_busy, ing_idle, ing_applied_valid,
                ing_applied_slot, ing_active_enable, ing_agc_gain);
    end
    seen_valid = rst_n && ing_valid;
    seen_slot = ing_slot;
    seen_scnt = ing_scnt;
    seen_applied_valid = rst_n && ing_applied_valid;
    seen_applied_slot = ing_applied_slot;
    seen_aligned = rst_n && ing_aligned;
  end

  integer seed;
  integer num_cycles;
  string log_name;

  integer now = 0;
  integer phase = PHASE_NORMAL;
  integer gap_div = 30;
  integer error_div = 60;
  integer outage_div = 3000;
  integer commit_div = 150;
  integer drive_slot = 0;
  integer outage_left = 0;
  integer reset_left = 0;
  integer reset_release = -1;
  integer mid_reset_at = -1;
  integer bulk_enable_at = -1;
  integer resync_at = -1000;
  integer release_at = 0;
  integer hold_until = -1;
  integer phase_end = PHASE_SAMPLES * NUM_CARRIERS;
  integer resync_soon_at = -1;
  integer extra_hold_until = -1;

  integer state[NUM_CARRIERS];
  integer quiet_from[NUM_CARRIERS];
  integer mark_at[NUM_CARRIERS];
  integer mark_target[NUM_CARRIERS];
  integer direct_aim[NUM_CARRIERS];
  integer level[NUM_CARRIERS];
  reg shadow_on[NUM_CARRIERS];

  // next values of the inputs, assigned once per cycle. Verilator dropped one of two
  // nonblocking writes to slices of ctx_shadow_cfg in one cycle, so the shadow is built here.
  reg [CFG_W*NUM_CARRIERS-1:0] shadow_next = '0;
  reg [NUM_CARRIERS-1:0] direct_next;
  reg mark_next;
  reg [SLOT_W-1:0] mark_slot_next;
  reg [PZL_SCNT_W-1:0] mark_target_next;
  reg resync_next;

  function automatic integer rand_range(input integer low, input integer high);
    rand_range = low + int'($urandom % (high - low + 1));
  endfunction

  function automatic [31:0] agc_value(input integer ref_level, input integer rate,
                                      input integer freeze);
    agc_value = 32'(ref_level) << PZL_AGC_REF_LSB | 32'(rate) << PZL_AGC_RATE_LSB |
        32'(freeze) << PZL_AGC_FREEZE_BIT;
  endfunction

  function automatic [PZL_IQ_W-1:0] rand_sample(input integer amplitude);
    integer value;
    case (phase)
      PHASE_PUMP_DOWN: value = ($urandom % 2) ? SAMPLE_MAX : SAMPLE_MIN;
      PHASE_PUMP_UP: value = rand_range(-2, 2);
      default: begin
        value = rand_range(-amplitude, amplitude);
        if ($urandom % 50 == 0) value = ($urandom % 2) ? SAMPLE_MAX : SAMPLE_MIN;
      end
    endcase
    rand_sample = value[PZL_IQ_W-1:0];
  endfunction

  task automatic write_shadow(input integer carrier, input bit enable);
    reg [CFG_W-1:0] value;
    value = $urandom & PZL_CFG_MASK;
    value[PZL_CFG_ENABLE_BIT] = enable;
    shadow_next[carrier*CFG_W+:CFG_W] = value;
    shadow_on[carrier] = enable;
  endtask

  task automatic direct_apply(input integer carrier);
    direct_next[carrier] = 1'b1;
    hold_until = now + HOLD_CYCLES - 1;
    if (shadow_on[carrier] && state[carrier] == CARRIER_OFF) begin
      level[carrier] = 50 << rand_range(0, 5);
    end
    state[carrier] = shadow_on[carrier] ? CARRIER_ON : CARRIER_OFF;
    quiet_from[carrier] = now + 1;
    direct_aim[carrier] = AIM_NONE;
  endtask

  // mark timing as the interpolator does it, exactly at the target sample, or anywhere ahead
  task automatic schedule_mark(input integer carrier, input integer count);
    integer observed;
    integer mark_cycle;
    integer ahead;
    observed = now - 1;
    case ($urandom % 3)
      0: begin
        mark_cycle = observed + PZL_MARK_LEAD - PZL_ING_LAT;
        ahead = K_A;
      end
      1: begin
        ahead = rand_range(1, 2);
        mark_cycle = observed - PZL_ING_LAT + ahead * NUM_CARRIERS;
      end
      default: begin
        mark_cycle = observed + 1 + rand_range(0, 2 * NUM_CARRIERS);
        ahead = (mark_cycle - observed + PZL_ING_LAT + NUM_CARRIERS - 1) / NUM_CARRIERS;
        if ($urandom % 6 == 0) ahead = ahead + 1;
        if ($urandom % 30 == 0) ahead = ahead - 1;
      end
    endcase
    mark_at[carrier] = (mark_cycle < now) ? now : mark_cycle;
    mark_target[carrier] = (count + ahead) % SCNT_MOD;
    state[carrier] = CARRIER_MARK_DUE;
  endtask

  task automatic start_phase();
    gap_div = 30;
    error_div = 60;
    outage_div = 3000;
    commit_div = 150;
    case (phase)
      PHASE_PUMP_DOWN: begin
        ctx_agc <= agc_value(rand_range(0, 2), 0, 0);
        commit_div = 1000;
      end
      PHASE_PUMP_UP: ctx_agc <= agc_value(REF_MAX - rand_range(0, 64), rand_range(0, 1), 0);
      PHASE_ERRORS: begin
        ctx_agc <= PZL_AGC_RESET;
        gap_div = 5;
        error_div = 8;
        outage_div = 500;
      end
      PHASE_RANDOM_AGC: ctx_agc <= agc_value(rand_range(0, REF_MAX), rand_range(0, RATE_MAX),
                                             ($urandom % 3) == 0);
      default: ctx_agc <= PZL_AGC_RESET;
    endcase
  endtask

  task automatic clear_carriers();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      state[c] = CARRIER_OFF;
      quiet_from[c] = 0;
      mark_at[c] = 0;
      mark_target[c] = 0;
      direct_aim[c] = AIM_NONE;
      level[c] = 50 << (c % 6);
      shadow_on[c] = 1'b0;
    end
    shadow_next = '0;
    ctx_shadow_cfg <= '0;
  endtask

  task automatic drive_random_sample();
    reg [PZL_IQ_W-1:0] sample_i;
    reg [PZL_IQ_W-1:0] sample_q;
    sample_i = $urandom;
    sample_q = $urandom;
    s_axis_tvalid <= ($urandom % 4) != 0;
    s_axis_tdata <= {sample_q, sample_i};
    s_axis_tuser <= $urandom;
  endtask

  task automatic drive_stream();
    reg tvalid;
    reg [SLOT_W-1:0] tuser;
    if (outage_left > 0) begin
      outage_left = outage_left - 1;
      tvalid = 1'b0;
    end else begin
      tvalid = ($urandom % gap_div) != 0;
      if ($urandom % outage_div == 0) outage_left = rand_range(1, 40);
    end

    // slot errors only once the counter is aligned, so that it always adopts the true slot
    tuser = drive_slot[SLOT_W-1:0];
    if (!tvalid) begin
      tuser = $urandom;
    end else if (seen_aligned && $urandom % error_div == 0) begin
      tuser = SLOT_W'((drive_slot + rand_range(1, NUM_CARRIERS - 1)) % NUM_CARRIERS);
    end

    s_axis_tvalid <= tvalid;
    s_axis_tdata <= {rand_sample(level[drive_slot]), rand_sample(level[drive_slot])};
    s_axis_tuser <= tuser;
  endtask

  task automatic drive_cycle();
    reg stopped;
    reg quiet;
    reg direct_ok;
    reg hold;
    integer carrier;
    integer choice;

    direct_next = '0;
    mark_next = 1'b0;
    resync_next = 1'b0;

    // reset pulses
    if (now == mid_reset_at) reset_left = RESET_CYCLES;
    if (reset_left > 0) begin
      reset_left = reset_left - 1;
      rst_n <= 1'b0;
      drive_random_sample();
      ctx_direct_apply <= '0;
      ctx_resync <= 1'b0;
      ctx_align_hold <= 1'b0;
      itp_mark_valid <= 1'b0;
      if (reset_left == 0) begin
        reset_release = now + 1;
        clear_carriers();
        resync_at = now - 2 * NUM_CARRIERS;
        release_at = now + 1 + rand_range(4, 3 * NUM_CARRIERS);
        bulk_enable_at = now + 3;
        hold_until = -1;
        extra_hold_until = -1;
        outage_left = 0;
      end
      drive_slot = (drive_slot + 1) % NUM_CARRIERS;
      return;
    end
    rst_n <= 1'b1;

    // the gain needs about 620 samples to fall from 1.0 to the clamp at 0
    if (now >= phase_end) begin
      phase = (phase + 1) % NUM_PHASES;
      phase_end = now + PHASE_SAMPLES * NUM_CARRIERS * (phase == PHASE_PUMP_DOWN ? 2 : 1);
      start_phase();
    end
    if (phase == PHASE_RANDOM_AGC && $urandom % (50 * NUM_CARRIERS) == 0) start_phase();

    stopped = now < resync_at + NUM_CARRIERS;
    quiet = !stopped && now < release_at;
    // no sample of any carrier is inside the ingress from two cycles after a resync until release
    direct_ok = now >= resync_at + 2 && now < release_at;

    // tokens and apply reports of the last cycle
    if (seen_valid && state[seen_slot] == CARRIER_WAIT_TOKEN) begin
      schedule_mark(seen_slot, seen_scnt);
    end
    if (seen_applied_valid && state[seen_applied_slot] == CARRIER_ARMED) begin
      state[seen_applied_slot] = shadow_on[seen_applied_slot] ? CARRIER_ON : CARRIER_OFF;
      quiet_from[seen_applied_slot] = now;
    end

    // resync
    if (!stopped && !quiet && ($urandom % 2500 == 0 || now == resync_soon_at)) resync_next = 1'b1;
    if (stopped && $urandom % (12 * NUM_CARRIERS) == 0) resync_next = 1'b1;
    if (quiet && $urandom % (16 * NUM_CARRIERS) == 0) resync_next = 1'b1;
    if (resync_next) begin
      resync_at = now;
      release_at = now + NUM_CARRIERS + rand_range(0, 3 * NUM_CARRIERS);
      drive_slot = rand_range(0, NUM_CARRIERS - 1);
      outage_left = 0;
    end

    // enable every carrier after reset
    if (now == bulk_enable_at) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        write_shadow(c, 1'b1);
        direct_apply(c);
      end
    end

    // commits while the ingress holds no sample, pending ones included
    if (direct_ok && $urandom % 3 == 0) begin
      repeat (rand_range(1, 2)) begin
        carrier = rand_range(0, NUM_CARRIERS - 1);
        choice = rand_range(0, 9);
        case (state[carrier])
          CARRIER_ON: begin
            if (choice < 5) write_shadow(carrier, 1'b1);
            else if (choice < 8) write_shadow(carrier, 1'b0);
          end
          CARRIER_OFF: write_shadow(carrier, choice < 7);
          default: ;
        endcase
        direct_apply(carrier);
      end
    end

    // marked commits of enabled carriers, direct ones of disabled carriers
    if ($urandom % commit_div == 0) begin
      carrier = rand_range(0, NUM_CARRIERS - 1);
      if (state[carrier] == CARRIER_ON) begin
        write_shadow(carrier, $urandom % 2);
        state[carrier] = CARRIER_WAIT_TOKEN;
      end else if (state[carrier] == CARRIER_OFF && direct_aim[carrier] == AIM_NONE &&
                   now >= quiet_from[carrier]) begin
        write_shadow(carrier, $urandom % 8 != 0);
        direct_aim[carrier] = rand_range(AIM_NOW, AIM_SLOT_NOW);
      end
    end

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (direct_aim[c] != AIM_NONE && state[c] == CARRIER_OFF && now >= quiet_from[c]) begin
        if (direct_aim[c] == AIM_NOW || stopped || quiet ||
            (direct_aim[c] == AIM_SLOT_NEXT && (drive_slot + 1) % NUM_CARRIERS == c) ||
            (direct_aim[c] == AIM_SLOT_NOW && drive_slot == c)) begin
          direct_apply(c);
        end
      end
    end

    // one mark per cycle
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!mark_next && state[c] == CARRIER_MARK_DUE && now >= mark_at[c]) begin
        mark_next = 1'b1;
        mark_slot_next = SLOT_W'(c);
        mark_target_next = PZL_SCNT_W'(mark_target[c]);
        state[c] = CARRIER_ARMED;
        if ($urandom % 8 == 0) resync_soon_at = now + rand_range(0, NUM_CARRIERS);
      end
    end

    // alignment hold, with extra held samples while unaligned
    if (quiet && now > extra_hold_until && $urandom % 8 == 0) begin
      extra_hold_until = now + rand_range(0, 3);
    end
    hold = now <= hold_until || (quiet && now <= extra_hold_until);

    // input stream
    if (resync_next || stopped) begin
      drive_random_sample();
    end else if (quiet) begin
      drive_random_sample();
      s_axis_tvalid <= (hold && $urandom % 4 != 0) || now == reset_release;
    end else begin
      drive_stream();
    end
    drive_slot = (drive_slot + 1) % NUM_CARRIERS;

    ctx_shadow_cfg <= shadow_next;
    ctx_direct_apply <= direct_next;
    ctx_resync <= resync_next;
    ctx_align_hold <= hold;
    itp_mark_valid <= mark_next;
    itp_mark_slot <= mark_slot_next;
    itp_mark_target <= mark_target_next;
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", num_cycles)) num_cycles = 40000;
    if (!$value$plusargs("LOG=%s", log_name)) log_name = "ingress_unit.log";
    void'($urandom(seed));

    log_file = $fopen(log_name, "w");
    $fdisplay(log_file, "N %0d SEED %0d", NUM_CARRIERS, seed);
    clear_carriers();
    mark_slot_next = '0;
    mark_target_next = '0;
    mid_reset_at = num_cycles / 2;

    @(posedge clk);
    now = 1;
    logging = 1'b1;
    reset_left = RESET_CYCLES;
    while (now < num_cycles) begin
      drive_cycle();
      @(posedge clk);
      now = now + 1;
    end

    $fdisplay(log_file, "E %0d", now);
    $fclose(log_file);
    $finish;
  end

endmodule
