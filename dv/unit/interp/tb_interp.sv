module tb_interp;

  parameter NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  // latest correction that the target sample can still use, at full rate
  localparam TED_MAX_DELAY = PZL_ITP_L_T * NUM_CARRIERS - 1 - PZL_ITP_LAT;
  localparam SCHEDULE_SIZE = 128;
  localparam PAUSE_MAX = 400;
  localparam REENABLE_MAX = 600;
  localparam PENDING_MAX = 60;
  localparam START_CYCLE = 4;
  localparam START_DELAY = 2;
  // shadows and marks wait this long after a direct apply, as pzl_ctx keeps the commit pending
  localparam LOAD_LAG = 2 * NUM_CARRIERS;

  // step range 1.1 to 2.0 in Q2.30
  localparam longint STEP_LOW = 64'd1181116006;
  localparam longint STEP_HIGH = 64'd2147483648;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  // the token is prepared one cycle before it reaches the interpolator
  reg next_valid;
  reg [SLOT_W-1:0] next_slot;
  reg next_first;
  reg [PZL_SCNT_W-1:0] next_scnt;
  reg signed [PZL_DATA_W-1:0] next_i;
  reg signed [PZL_DATA_W-1:0] next_q;
  reg mf_valid;
  reg [SLOT_W-1:0] mf_slot;
  reg mf_first;
  reg [PZL_SCNT_W-1:0] mf_scnt;
  reg signed [PZL_DATA_W-1:0] mf_i;
  reg signed [PZL_DATA_W-1:0] mf_q;
  reg [REG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  reg [PZL_STEP_W*NUM_CARRIERS-1:0] ctx_shadow_step;
  reg [NUM_CARRIERS-1:0] ctx_pending;
  reg [NUM_CARRIERS-1:0] ctx_direct_apply;
  reg ted_corr_valid;
  reg [SLOT_W-1:0] ted_corr_slot;
  reg [PZL_STEP_W-1:0] ted_corr_value;
  reg [PZL_SCNT_W-1:0] ted_corr_target;

  wire itp_valid;
  wire [SLOT_W-1:0] itp_slot;
  wire itp_first;
  wire itp_apply;
  wire itp_ontime;
  wire [PZL_SCNT_W-1:0] itp_scnt;
  wire signed [PZL_DATA_W-1:0] itp_i;
  wire signed [PZL_DATA_W-1:0] itp_q;
  wire itp_mark_valid;
  wire [SLOT_W-1:0] itp_mark_slot;
  wire [PZL_SCNT_W-1:0] itp_mark_target;
  wire itp_applied_valid;
  wire [SLOT_W-1:0] itp_applied_slot;

  pzl_interp #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .mf_pre_valid     (next_valid),
      .mf_pre_slot      (next_slot),
      .mf_valid         (mf_valid),
      .mf_slot          (mf_slot),
      .mf_first         (mf_first),
      .mf_scnt          (mf_scnt),
      .mf_i             (mf_i),
      .mf_q             (mf_q),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_step  (ctx_shadow_step),
      .ctx_mark_pending (ctx_pending),
      .ctx_direct_apply (ctx_direct_apply),
      .ted_corr_valid   (ted_corr_valid),
      .ted_corr_slot    (ted_corr_slot),
      .ted_corr_value   (ted_corr_value),
      .ted_corr_target  (ted_corr_target),
      .itp_pre_valid    (),
      .itp_pre_slot     (),
      .itp_valid        (itp_valid),
      .itp_slot         (itp_slot),
      .itp_first        (itp_first),
      .itp_apply        (itp_apply),
      .itp_ontime       (itp_ontime),
      .itp_scnt         (itp_scnt),
      .itp_i            (itp_i),
      .itp_q            (itp_q),
      .itp_mark_valid   (itp_mark_valid),
      .itp_mark_slot    (itp_mark_slot),
      .itp_mark_target  (itp_mark_target),
      .itp_applied_valid(itp_applied_valid),
      .itp_applied_slot (itp_applied_slot)
  );

  // run options
  int unsigned seed = 1;
  int unsigned cycles = 100000;
  int unsigned active_carriers = NUM_CARRIERS;
  int log_file;
  string log_name = "interp.log";

  // ingress and context model
  longint cycle = 0;
  int unsigned phase = 0;
  int unsigned pause_left = 0;
  longint last_token_cycle = 0;
  bit ingress_enable[NUM_CARRIERS];
  bit ingress_first[NUM_CARRIERS];
  bit [PZL_SCNT_W-1:0] ingress_scnt[NUM_CARRIERS];
  bit mark_armed[NUM_CARRIERS];
  bit [PZL_SCNT_W-1:0] mark_target[NUM_CARRIERS];
  bit disabling[NUM_CARRIERS];
  longint pending_fall[NUM_CARRIERS];
  longint reenable_at[NUM_CARRIERS];
  longint load_until[NUM_CARRIERS];
  longint start_at[NUM_CARRIERS];
  real tone_phase[NUM_CARRIERS];
  real tone_rate[NUM_CARRIERS];
  int unsigned data_mode[NUM_CARRIERS];

  // detector model, one correction per cycle
  bit corr_busy[SCHEDULE_SIZE];
  bit [SLOT_W-1:0] corr_slot[SCHEDULE_SIZE];
  bit [PZL_STEP_W-1:0] corr_value[SCHEDULE_SIZE];
  bit [PZL_SCNT_W-1:0] corr_target[SCHEDULE_SIZE];
  longint last_delivery[NUM_CARRIERS];

  function automatic longint random_range(longint low, longint high);
    longint span;
    span = high - low + 1;
    return low + longint'({$urandom, $urandom} % span);
  endfunction

  function automatic bit [PZL_STEP_W-1:0] random_step();
    return PZL_STEP_W'(random_range(STEP_LOW, STEP_HIGH));
  endfunction

  function automatic bit [PZL_STEP_W-1:0] random_correction();
    int unsigned kind;
    kind = $urandom % 100;
    if (kind < 2) return $urandom;
    if (kind < 6) return PZL_STEP_W'(random_range(-(64'sd1 <<< 29), 64'sd1 <<< 29));
    return PZL_STEP_W'(random_range(-(64'sd1 <<< 22), 64'sd1 <<< 22));
  endfunction

  function automatic bit signed [PZL_DATA_W-1:0] random_sample(int carrier, bit quadrature);
    real value;
    case (data_mode[carrier])
      0: return PZL_DATA_W'($urandom);
      1: return PZL_DATA_W'($urandom % 4096) - 16'sd2048;
      default: begin
        value = 24000.0 * (quadrature ? $sin(tone_phase[carrier]) : $cos(tone_phase[carrier]));
        return PZL_DATA_W'($rtoi(value));
      end
    endcase
  endfunction

  task automatic schedule_correction(int carrier, bit [PZL_SCNT_W-1:0] scnt);
    longint earliest;
    longint delivery;
    int unsigned index;

    // random latency, in order per carrier, and a free cycle found below the pick first
    earliest = cycle + 1;
    if (earliest <= last_delivery[carrier]) earliest = last_delivery[carrier] + 1;
    delivery = cycle + 1 + $urandom % TED_MAX_DELAY;
    if (delivery < earliest) delivery = earliest;
    while (delivery > earliest && corr_busy[delivery%SCHEDULE_SIZE]) delivery--;
    while (corr_busy[delivery%SCHEDULE_SIZE]) delivery++;
    index = delivery % SCHEDULE_SIZE;
    last_delivery[carrier] = delivery;
    corr_busy[index] = 1'b1;
    corr_slot[index] = SLOT_W'(carrier);
    corr_value[index] = random_correction();
    corr_target[index] = scnt + PZL_SCNT_W'(PZL_ITP_L_T);
  endtask

  task automatic commit(int carrier, bit [PZL_STEP_W-1:0] step, bit enable, bit direct);
    ctx_shadow_step[carrier*PZL_STEP_W+:PZL_STEP_W] <= step;
    ctx_shadow_cfg[carrier*REG_W+:REG_W] <= {31'd0, enable};
    if (direct) begin
      ctx_direct_apply[carrier] <= 1'b1;
      load_until[carrier] = cycle + 1 + LOAD_LAG;
    end else begin
      ctx_pending[carrier] <= 1'b1;
    end
    $fwrite(log_file, "%s %0d %0d %0d %0d\n", direct ? "D" : "P", cycle + 1, carrier, step, enable);
  endtask

  // observe the current cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (mf_valid) begin
        $fwrite(log_file, "T %0d %0d %0d %0d %0d %0d %0d\n", cycle, mf_slot, mf_scnt, mf_first,
                ctx_pending[mf_slot], mf_i, mf_q);
      end
      if (ted_corr_valid) begin
        $fwrite(log_file, "C %0d %0d %0d %0d\n", cycle, ted_corr_slot, ted_corr_value,
                ted_corr_target);
      end
      if (dut.strobe_s1) begin
        $fwrite(log_file, "U %0d %0d %0d %0d\n", cycle, dut.slot_s1, dut.scnt_s1,
                dut.time_s1[PZL_MU_W-1:0]);
      end
      if (itp_valid) begin
        $fwrite(log_file, "O %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, itp_slot, itp_scnt,
                itp_ontime, itp_first, itp_apply, itp_i, itp_q);
      end
      if (itp_mark_valid) begin
        $fwrite(log_file, "K %0d %0d %0d\n", cycle, itp_mark_slot, itp_mark_target);
      end
      if (itp_applied_valid) begin
        $fwrite(log_file, "A %0d %0d\n", cycle, itp_applied_slot);
      end
      if (dut.load_valid_s0) begin
        $fwrite(log_file, "L %0d %0d %0d\n", cycle, dut.load_slot_s0,
                !dut.token_load_s0 ? 0 : (itp_mark_valid ? 2 : 1));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      mf_valid <= next_valid;
      mf_slot  <= next_slot;
      mf_first <= next_first;
      mf_scnt  <= next_scnt;
      mf_i     <= next_i;
      mf_q     <= next_q;
    end
  end

  // drive the next cycle
  always @(posedge clk) begin
    int carrier;
    int unsigned index;
    bit token;

    if (rst_n) begin
      ctx_direct_apply <= {NUM_CARRIERS{1'b0}};

      // ingress apply target from the mark
      if (itp_mark_valid) begin
        mark_armed[itp_mark_slot]  = 1'b1;
        mark_target[itp_mark_slot] = itp_mark_target;
      end

      // detector returns a correction for every on-time interpolant
      if (itp_valid && itp_ontime) begin
        schedule_correction(itp_slot, itp_scnt);
      end

      // report of the applied commit ends pending later
      if (itp_applied_valid && !disabling[itp_applied_slot]) begin
        pending_fall[itp_applied_slot] = cycle + 1 + $urandom % PENDING_MAX;
      end

      for (carrier = 0; carrier < int'(active_carriers); carrier++) begin
        if (ctx_pending[carrier] && pending_fall[carrier] == cycle + 1) begin
          ctx_pending[carrier] <= 1'b0;
          $fwrite(log_file, "Q %0d %0d\n", cycle + 1, carrier);
          if (disabling[carrier]) reenable_at[carrier] = cycle + 1 + $urandom % REENABLE_MAX;
        end
        if (!ctx_pending[carrier] && reenable_at[carrier] == cycle + 1) begin
          disabling[carrier] = 1'b0;
          start_at[carrier]  = cycle + 1 + START_DELAY;
          commit(carrier, random_step(), 1'b1, 1'b1);
        end
        if (start_at[carrier] == cycle + 1) begin
          ingress_enable[carrier] = 1'b1;
          ingress_first[carrier] = 1'b1;
          ingress_scnt[carrier] = '0;
          data_mode[carrier] = $urandom % 3;
        end
      end

      // new commits, some of them disables
      if ($urandom % 200 == 0) begin
        carrier = $urandom % active_carriers;
        if (ingress_enable[carrier] && !ctx_pending[carrier] && !disabling[carrier]
            && cycle + 1 > load_until[carrier]) begin
          if ($urandom % 4 == 0) begin
            disabling[carrier] = 1'b1;
            pending_fall[carrier] = -1;
            commit(carrier, random_step(), 1'b0, 1'b0);
          end else begin
            pending_fall[carrier] = -1;
            commit(carrier, random_step(), 1'b1, 1'b0);
          end
        end
      end

      // pauses as a resync makes, with a direct step change when the pipeline is empty
      if (pause_left == 0 && $urandom % 3000 == 0) begin
        pause_left = NUM_CARRIERS + $urandom % PAUSE_MAX;
        phase = $urandom % NUM_CARRIERS;
      end
      if (pause_left != 0) begin
        pause_left--;
        if (cycle - last_token_cycle > 2 * PZL_ITP_LAT && $urandom % 64 == 0) begin
          carrier = $urandom % active_carriers;
          if (ingress_enable[carrier] && !ctx_pending[carrier] && !disabling[carrier]
              && cycle + 1 > load_until[carrier]) begin
            commit(carrier, random_step(), 1'b1, 1'b1);
          end
        end
      end

      // sample token of the next slot
      carrier = int'((cycle + 1 + phase) % NUM_CARRIERS);
      token   = pause_left == 0 && carrier < int'(active_carriers) && ingress_enable[carrier];
      if (token && mark_armed[carrier] && mark_target[carrier] == ingress_scnt[carrier]) begin
        mark_armed[carrier] = 1'b0;
        ingress_enable[carrier] = ctx_shadow_cfg[carrier*REG_W];
        token = ingress_enable[carrier];
        if (!token) pending_fall[carrier] = cycle + 1 + PZL_DRAIN_CYCLES;
      end
      next_valid <= token;
      next_slot  <= SLOT_W'(carrier);
      if (token) begin
        last_token_cycle = cycle + 1;
        next_first <= ingress_first[carrier];
        next_scnt  <= ingress_scnt[carrier];
        next_i     <= random_sample(carrier, 1'b0);
        next_q     <= random_sample(carrier, 1'b1);
        tone_phase[carrier] += tone_rate[carrier];
        ingress_first[carrier] = 1'b0;
        ingress_scnt[carrier]++;
      end

      // correction for the next cycle
      index = (cycle + 1) % SCHEDULE_SIZE;
      ted_corr_valid <= corr_busy[index];
      if (corr_busy[index]) begin
        ted_corr_slot   <= corr_slot[index];
        ted_corr_value  <= corr_value[index];
        ted_corr_target <= corr_target[index];
        corr_busy[index] = 1'b0;
      end

      if (cycle == cycles) begin
        $fclose(log_file);
        $finish;
      end
    end
    cycle <= cycle + 1;
  end

  initial begin
    int carrier;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("CARRIERS=%d", active_carriers));
    void'($value$plusargs("LOG=%s", log_name));
    void'($urandom(seed));
    log_file = $fopen(log_name, "w");
    $fwrite(log_file, "N %0d %0d %0d %0d\n", NUM_CARRIERS, PZL_ITP_LAT, PZL_ITP_K_A, PZL_ITP_L_T);

    next_valid = 1'b0;
    next_slot = '0;
    next_first = 1'b0;
    next_scnt = '0;
    next_i = '0;
    next_q = '0;
    mf_valid = 1'b0;
    mf_slot = '0;
    mf_first = 1'b0;
    mf_scnt = '0;
    mf_i = '0;
    mf_q = '0;
    ctx_shadow_cfg = '0;
    ctx_shadow_step = '0;
    ctx_pending = '0;
    ctx_direct_apply = '0;
    ted_corr_valid = 1'b0;
    ted_corr_slot = '0;
    ted_corr_value = '0;
    ted_corr_target = '0;
    for (carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      ingress_enable[carrier] = 1'b0;
      ingress_first[carrier] = 1'b1;
      ingress_scnt[carrier] = '0;
      mark_armed[carrier] = 1'b0;
      disabling[carrier] = 1'b0;
      pending_fall[carrier] = -1;
      reenable_at[carrier] = carrier < int'(active_carriers) ? START_CYCLE : -1;
      load_until[carrier] = -1;
      start_at[carrier] = -1;
      last_delivery[carrier] = 0;
      tone_phase[carrier] = 0.0;
      tone_rate[carrier] = 0.05 + 0.5 * ($urandom % 1000) / 1000.0;
      data_mode[carrier] = carrier % 3;
    end
    for (carrier = 0; carrier < SCHEDULE_SIZE; carrier++) corr_busy[carrier] = 1'b0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

endmodule
