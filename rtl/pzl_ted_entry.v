module pzl_ted_entry (
    clk,
    rst_n,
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
    ctx_shadow_cfg,
    ctx_shadow_tloop,
    ctx_shadow_tpull,
    ctx_shadow_step,
    ctx_direct_apply,
    ctx_tlock,
    ctx_rho_min,
    ted_applied_valid,
    ted_applied_slot,
    first_valid_s0,
    first_slot_s0,
    valid_s1,
    start_s1,
    apply_s1,
    slot_s1,
    mode_s1,
    target_s1,
    i_s1,
    q_s1,
    mid_i_s1,
    mid_q_s1,
    lock_on_s1,
    lock_off_s1,
    lock_avg_s1,
    hop_enable_s1,
    gains_s1,
    tpull_s1,
    ratio_s1,
    cordic_valid_s1,
    cordic_i_s1,
    cordic_q_s1,
    recip_valid_s1,
    recip_i_s1,
    recip_q_s1,
    recip_rho_s1,
    direct_valid_s1
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam SAMPLE_W = 2 * PZL_DATA_W;
  localparam MODE_W = 2;
  localparam GAINS_W = PZL_TED_GAINS_W;
  localparam CONFIG_W = MODE_W + 1 + GAINS_W + PZL_TPULL_W + PZL_TED_RATIO_W;
  localparam [REG_W:0] STEP_HALF = 1 << (PZL_TED_RATIO_SHIFT - 1);
  localparam CORR_STEPS = (PZL_TED_CORR_SPAN + NUM_CARRIERS - 1) / NUM_CARRIERS;
  localparam [PZL_SCNT_W-1:0] CORR_OFFSET = CORR_STEPS[PZL_SCNT_W-1:0];
  localparam [NUM_CARRIERS-1:0] ONE_HOT_BASE = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire itp_pre_valid;
  input wire [SLOT_W-1:0] itp_pre_slot;
  input wire itp_valid;
  input wire [SLOT_W-1:0] itp_slot;
  input wire itp_first;
  input wire itp_apply;
  input wire itp_ontime;
  input wire [PZL_SCNT_W-1:0] itp_scnt;
  input wire signed [PZL_DATA_W-1:0] itp_i;
  input wire signed [PZL_DATA_W-1:0] itp_q;

  // only the MU field of CFG, the gain fields of TLOOP and the low half of RHO_MIN are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_tloop;
  input wire [REG_W-1:0] ctx_tlock;
  input wire [REG_W-1:0] ctx_rho_min;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PZL_TPULL_W*NUM_CARRIERS-1:0] ctx_shadow_tpull;
  input wire [REG_W*NUM_CARRIERS-1:0] ctx_shadow_step;
  input wire [NUM_CARRIERS-1:0] ctx_direct_apply;

  output wire ted_applied_valid;
  output wire [SLOT_W-1:0] ted_applied_slot;

  output wire first_valid_s0;
  output wire [SLOT_W-1:0] first_slot_s0;

  output reg valid_s1;
  output reg start_s1;
  output reg apply_s1;
  output reg [SLOT_W-1:0] slot_s1;
  output reg [MODE_W-1:0] mode_s1;
  output reg [PZL_SCNT_W-1:0] target_s1;
  output reg signed [PZL_DATA_W-1:0] i_s1;
  output reg signed [PZL_DATA_W-1:0] q_s1;
  output wire signed [PZL_DATA_W-1:0] mid_i_s1;
  output wire signed [PZL_DATA_W-1:0] mid_q_s1;
  output reg [PZL_TED_THR_W-1:0] lock_on_s1;
  output reg [PZL_TED_THR_W-1:0] lock_off_s1;
  output reg [PZL_TED_AVG_W-1:0] lock_avg_s1;
  output reg hop_enable_s1;
  output reg [GAINS_W-1:0] gains_s1;
  output reg [PZL_TPULL_W-1:0] tpull_s1;
  output reg [PZL_TED_RATIO_W-1:0] ratio_s1;

  output reg cordic_valid_s1;
  output reg signed [PZL_DATA_W-1:0] cordic_i_s1;
  output reg signed [PZL_DATA_W-1:0] cordic_q_s1;
  output reg recip_valid_s1;
  output reg signed [PZL_DATA_W-1:0] recip_i_s1;
  output reg signed [PZL_DATA_W-1:0] recip_q_s1;
  output reg [PZL_TED_RHO_W-1:0] recip_rho_s1;
  output reg direct_valid_s1;

  // active configuration, read one cycle ahead with the slot of the next token
  wire token_load;
  wire load_valid;
  wire [SLOT_W-1:0] load_slot;
  // owed rows are only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CARRIERS-1:0] config_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  pzl_cfg_load #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_cfg_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(ctx_direct_apply),
      .pre_valid       (itp_pre_valid),
      .pre_slot        (itp_pre_slot),
      .token_valid     (itp_valid),
      .token_slot      (itp_slot),
      .token_apply     (itp_apply & itp_ontime),
      .token_load      (token_load),
      .load_valid      (load_valid),
      .load_slot       (load_slot),
      .owed            (config_owed)
  );

  // load_slot is the token's own slot whenever a token is present
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] shadow_cfg_reg = ctx_shadow_cfg[load_slot*REG_W+:REG_W];
  wire [REG_W-1:0] shadow_tloop_reg = ctx_shadow_tloop[load_slot*REG_W+:REG_W];
  wire [REG_W:0] shadow_step_rounded = {1'b0, ctx_shadow_step[load_slot*REG_W+:REG_W]} + STEP_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CONFIG_W-1:0] shadow_config = {
    shadow_cfg_reg[PZL_CFG_MU_LSB+:MODE_W],
    shadow_tloop_reg[PZL_TED_HOP_EN_BIT],
    shadow_tloop_reg[PZL_GAIN_KI_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    shadow_tloop_reg[PZL_GAIN_KI_MANT_LSB+:PZL_GAIN_MANT_W],
    shadow_tloop_reg[PZL_GAIN_KP_SHIFT_LSB+:PZL_GAIN_SHIFT_W],
    shadow_tloop_reg[PZL_GAIN_KP_MANT_LSB+:PZL_GAIN_MANT_W],
    ctx_shadow_tpull[load_slot*PZL_TPULL_W+:PZL_TPULL_W],
    shadow_step_rounded[REG_W:PZL_TED_RATIO_SHIFT]
  };
  wire [CONFIG_W-1:0] config_read;

  pzl_ram_1r1w #(
      .WIDTH(CONFIG_W),
      .DEPTH(NUM_CARRIERS)
  ) u_config_ram (
      .clk    (clk),
      .rd_en  (itp_pre_valid),
      .rd_addr(itp_pre_slot),
      .rd_data(config_read),
      .wr_en  (load_valid),
      .wr_addr(load_slot),
      .wr_data(shadow_config)
  );

  wire [CONFIG_W-1:0] config_field = token_load ? shadow_config : config_read;
  wire [MODE_W-1:0] mode_field = config_field[CONFIG_W-1-:MODE_W];

  // input register
  reg valid_s0;
  reg ontime_s0;
  reg first_s0;
  reg apply_s0;
  reg [SLOT_W-1:0] slot_s0;
  reg [MODE_W-1:0] mode_field_s0;
  reg hop_enable_s0;
  reg [GAINS_W-1:0] gains_s0;
  reg [PZL_TPULL_W-1:0] tpull_s0;
  reg [PZL_TED_RATIO_W-1:0] ratio_s0;
  reg [PZL_SCNT_W-1:0] scnt_s0;
  reg signed [PZL_DATA_W-1:0] i_s0;
  reg signed [PZL_DATA_W-1:0] q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0  <= 1'b0;
      ontime_s0 <= 1'b0;
      first_s0  <= 1'b0;
      apply_s0  <= 1'b0;
      slot_s0   <= {SLOT_W{1'b0}};
    end else begin
      valid_s0  <= itp_valid;
      ontime_s0 <= itp_ontime;
      first_s0  <= itp_first;
      apply_s0  <= itp_apply;
      slot_s0   <= itp_slot;
    end
  end

  wire clk_s0;

  pzl_clock_gate u_gate_s0 (
      .clk        (clk),
      .enable     (itp_valid),
      .test_enable(1'b0),
      .gated_clk  (clk_s0)
  );

  always @(posedge clk_s0) begin
    mode_field_s0 <= mode_field;
    hop_enable_s0 <= config_field[CONFIG_W-MODE_W-1];
    gains_s0      <= config_field[PZL_TED_RATIO_W+PZL_TPULL_W+:GAINS_W];
    tpull_s0      <= config_field[PZL_TED_RATIO_W+:PZL_TPULL_W];
    ratio_s0      <= config_field[PZL_TED_RATIO_W-1:0];
    scnt_s0       <= itp_scnt;
    i_s0          <= itp_i;
    q_s0          <= itp_q;
  end

  // first flag held over a mid interpolant
  reg [NUM_CARRIERS-1:0] restart;

  wire symbol_s0 = valid_s0 & ontime_s0;
  wire load_s0 = symbol_s0 & apply_s0;
  wire [NUM_CARRIERS-1:0] slot_select_s0 = ONE_HOT_BASE << slot_s0;
  wire [NUM_CARRIERS-1:0] token_select_s0 = valid_s0 ? slot_select_s0 : {NUM_CARRIERS{1'b0}};
  wire restart_set_s0 = valid_s0 & first_s0 & ~ontime_s0;
  wire start_s0 = first_s0 | restart[slot_s0];

  assign ted_applied_valid = load_s0;
  assign ted_applied_slot  = slot_s0;
  assign first_valid_s0    = valid_s0 & first_s0;
  assign first_slot_s0     = slot_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart <= {NUM_CARRIERS{1'b0}};
    end else begin
      // a first flag on a mid interpolant moves to the next on-time one
      restart <= (restart & ~ctx_direct_apply & ~token_select_s0) | (restart_set_s0 ? slot_select_s0 : {NUM_CARRIERS{1'b0}});
    end
  end

  // value 3 of the MU field behaves as mu = 1
  wire mode_zero_s0 = mode_field_s0 == PZL_MU_ZERO;
  wire mode_minus1_s0 = mode_field_s0 == PZL_MU_MINUS1;
  wire [MODE_W-1:0] mode_s0 = (mode_zero_s0 | mode_minus1_s0) ? mode_field_s0 : PZL_MU_PLUS1;

  // mid interpolant store, written at s0 and read at s0 by the on-time token
  wire [SAMPLE_W-1:0] mid_read_s1;

  pzl_ram_1r1w #(
      .WIDTH(SAMPLE_W),
      .DEPTH(NUM_CARRIERS)
  ) u_mid_ram (
      .clk    (clk),
      .rd_en  (symbol_s0),
      .rd_addr(slot_s0),
      .rd_data(mid_read_s1),
      .wr_en  (valid_s0 & ~ontime_s0),
      .wr_addr(slot_s0),
      .wr_data({i_s0, q_s0})
  );

  // entry register
  reg mid_clear_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      start_s1 <= 1'b0;
      apply_s1 <= 1'b0;
      slot_s1  <= {SLOT_W{1'b0}};
    end else begin
      valid_s1 <= symbol_s0;
      start_s1 <= start_s0;
      apply_s1 <= apply_s0;
      slot_s1  <= slot_s0;
    end
  end

  wire clk_s1;

  pzl_clock_gate u_gate_s1 (
      .clk        (clk),
      .enable     (symbol_s0),
      .test_enable(1'b0),
      .gated_clk  (clk_s1)
  );

  always @(posedge clk_s1) begin
    mid_clear_s1 <= first_s0;
    mode_s1      <= mode_s0;
    target_s1    <= scnt_s0 + CORR_OFFSET;
    i_s1         <= i_s0;
    q_s1         <= q_s0;
    lock_on_s1   <= ctx_tlock[PZL_LOCK_ON_LSB+:PZL_TED_THR_W];
    lock_off_s1  <= ctx_tlock[PZL_LOCK_OFF_LSB+:PZL_TED_THR_W];
    lock_avg_s1  <= ctx_tlock[PZL_LOCK_AVG_LSB+:PZL_TED_AVG_W];
    hop_enable_s1 <= hop_enable_s0;
    gains_s1     <= gains_s0;
    tpull_s1     <= tpull_s0;
    ratio_s1     <= ratio_s0;
  end

  // the interpolant that carries itp_first has no mid interpolant before it
  assign mid_i_s1 = mid_clear_s1 ? {PZL_DATA_W{1'b0}} : mid_read_s1[SAMPLE_W-1:PZL_DATA_W];
  assign mid_q_s1 = mid_clear_s1 ? {PZL_DATA_W{1'b0}} : mid_read_s1[PZL_DATA_W-1:0];

  // normalizer inputs, held for tokens of the other modes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_s1 <= 1'b0;
      recip_valid_s1  <= 1'b0;
      direct_valid_s1 <= 1'b0;
    end else begin
      cordic_valid_s1 <= symbol_s0 & mode_zero_s0;
      recip_valid_s1  <= symbol_s0 & mode_minus1_s0;
      direct_valid_s1 <= symbol_s0 & ~mode_zero_s0 & ~mode_minus1_s0;
    end
  end

  wire cordic_clk_s1;

  pzl_clock_gate u_cordic_gate_s1 (
      .clk        (clk),
      .enable     (symbol_s0 && mode_zero_s0),
      .test_enable(1'b0),
      .gated_clk  (cordic_clk_s1)
  );

  always @(posedge cordic_clk_s1) begin
    cordic_i_s1 <= i_s0;
    cordic_q_s1 <= q_s0;
  end

  wire recip_clk_s1;

  pzl_clock_gate u_recip_gate_s1 (
      .clk        (clk),
      .enable     (symbol_s0 && mode_minus1_s0),
      .test_enable(1'b0),
      .gated_clk  (recip_clk_s1)
  );

  always @(posedge recip_clk_s1) begin
    recip_i_s1   <= i_s0;
    recip_q_s1   <= q_s0;
    recip_rho_s1 <= ctx_rho_min[PZL_TED_RHO_W-1:0];
  end

endmodule
