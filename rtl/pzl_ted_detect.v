module pzl_ted_detect (
    clk,
    rst_n,
    first_valid_s0,
    first_slot_s0,
    valid_s20,
    slot_s20,
    valid_s21,
    start_s21,
    slot_s21,
    mode_s21,
    norm_i_s21,
    norm_q_s21,
    mid_i_s21,
    mid_q_s21,
    target_s21,
    valid_s24,
    valid_s25,
    start_s25,
    slot_s25,
    u_s25,
    target_s25
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SAMPLE_W = 2 * PZL_DATA_W;
  localparam MODE_W = 2;
  localparam [NUM_CARRIERS-1:0] ONE_HOT_BASE = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire first_valid_s0;
  input wire [SLOT_W-1:0] first_slot_s0;

  input wire valid_s20;
  input wire [SLOT_W-1:0] slot_s20;
  input wire valid_s21;
  input wire start_s21;
  input wire [SLOT_W-1:0] slot_s21;
  input wire [MODE_W-1:0] mode_s21;
  input wire signed [PZL_DATA_W-1:0] norm_i_s21;
  input wire signed [PZL_DATA_W-1:0] norm_q_s21;
  input wire signed [PZL_DATA_W-1:0] mid_i_s21;
  input wire signed [PZL_DATA_W-1:0] mid_q_s21;
  input wire [PZL_SCNT_W-1:0] target_s21;

  output reg valid_s24;
  output reg valid_s25;
  output reg start_s25;
  output reg [SLOT_W-1:0] slot_s25;
  output reg signed [PZL_TED_U_W-1:0] u_s25;
  output reg [PZL_SCNT_W-1:0] target_s25;

  // previous normalized interpolant, read and written at the normalizer output
  wire [SAMPLE_W-1:0] prev_read_s21;

  pzl_ram_1r1w #(
      .WIDTH(SAMPLE_W),
      .DEPTH(NUM_CARRIERS)
  ) u_prev_ram (
      .clk    (clk),
      .rd_en  (valid_s20),
      .rd_addr(slot_s20),
      .rd_data(prev_read_s21),
      .wr_en  (valid_s21),
      .wr_addr(slot_s21),
      .wr_data({norm_i_s21, norm_q_s21})
  );

  // a row not written since reset or first reads as zero
  reg [NUM_CARRIERS-1:0] prev_known;
  reg prev_known_s21;

  wire [NUM_CARRIERS-1:0] prev_clear_s0 = first_valid_s0 ? (ONE_HOT_BASE << first_slot_s0) : {NUM_CARRIERS{1'b0}};
  wire [NUM_CARRIERS-1:0] prev_set_s21 = valid_s21 ? (ONE_HOT_BASE << slot_s21) : {NUM_CARRIERS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_known     <= {NUM_CARRIERS{1'b0}};
      prev_known_s21 <= 1'b0;
    end else begin
      prev_known <= (prev_known & ~prev_clear_s0) | prev_set_s21;
      if (valid_s20) begin
        prev_known_s21 <= prev_known[slot_s20];
      end
    end
  end

  wire signed [PZL_DATA_W-1:0] prev_i_s21 = prev_known_s21 ? prev_read_s21[SAMPLE_W-1:PZL_DATA_W] : {PZL_DATA_W{1'b0}};
  wire signed [PZL_DATA_W-1:0] prev_q_s21 = prev_known_s21 ? prev_read_s21[PZL_DATA_W-1:0] : {PZL_DATA_W{1'b0}};
  wire signed [PZL_TED_DIFF_W-1:0] diff_i_s21 = prev_i_s21 - norm_i_s21;
  wire signed [PZL_TED_DIFF_W-1:0] diff_q_s21 = prev_q_s21 - norm_q_s21;

  // detector difference
  reg valid_s22;
  reg start_s22;
  reg [SLOT_W-1:0] slot_s22;
  reg [MODE_W-1:0] mode_s22;
  reg signed [PZL_TED_DIFF_W-1:0] diff_i_s22;
  reg signed [PZL_TED_DIFF_W-1:0] diff_q_s22;
  reg signed [PZL_DATA_W-1:0] mid_i_s22;
  reg signed [PZL_DATA_W-1:0] mid_q_s22;
  reg [PZL_SCNT_W-1:0] target_s22;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s22 <= 1'b0;
    end else begin
      valid_s22 <= valid_s21;
    end
  end

  wire clk_s22;

  pzl_clock_gate u_gate_s22 (
      .clk        (clk),
      .enable     (valid_s21),
      .test_enable(1'b0),
      .gated_clk  (clk_s22)
  );

  always @(posedge clk_s22) begin
    start_s22  <= start_s21;
    slot_s22   <= slot_s21;
    mode_s22   <= mode_s21;
    diff_i_s22 <= start_s21 ? {PZL_TED_DIFF_W{1'b0}} : diff_i_s21;
    diff_q_s22 <= start_s21 ? {PZL_TED_DIFF_W{1'b0}} : diff_q_s21;
    mid_i_s22  <= mid_i_s21;
    mid_q_s22  <= mid_q_s21;
    target_s22 <= target_s21;
  end

  // detector products
  reg valid_s23;
  reg start_s23;
  reg [SLOT_W-1:0] slot_s23;
  reg [MODE_W-1:0] mode_s23;
  reg signed [PZL_TED_PROD_W-1:0] prod_i_s23;
  reg signed [PZL_TED_PROD_W-1:0] prod_q_s23;
  reg [PZL_SCNT_W-1:0] target_s23;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s23 <= 1'b0;
    end else begin
      valid_s23 <= valid_s22;
    end
  end

  wire clk_s23;

  pzl_clock_gate u_gate_s23 (
      .clk        (clk),
      .enable     (valid_s22),
      .test_enable(1'b0),
      .gated_clk  (clk_s23)
  );

  always @(posedge clk_s23) begin
    start_s23  <= start_s22;
    slot_s23   <= slot_s22;
    mode_s23   <= mode_s22;
    prod_i_s23 <= diff_i_s22 * mid_i_s22;
    prod_q_s23 <= diff_q_s22 * mid_q_s22;
    target_s23 <= target_s22;
  end

  // product sum, low part with the rounding half of the mode first
  localparam [PZL_TED_U_LOW_W-1:0] U_HALF_MU1 = 1 << (PZL_TED_U_SHIFT_MU1 - 1);
  localparam [PZL_TED_U_LOW_W-1:0] U_HALF_MU0 = 1 << (PZL_TED_U_SHIFT_MU0 - 1);
  localparam [PZL_TED_U_LOW_W-1:0] U_HALF_MUM1 = 1 << (PZL_TED_U_SHIFT_MUM1 - 1);

  reg start_s24;
  reg [SLOT_W-1:0] slot_s24;
  reg [MODE_W-1:0] mode_s24;
  reg [PZL_TED_U_CARRY_W-1:0] carry_s24;
  reg [PZL_TED_U_FRAC_W-1:0] frac_s24;
  reg signed [PZL_TED_U_HIGH_W-1:0] high_i_s24;
  reg signed [PZL_TED_U_HIGH_W-1:0] high_q_s24;
  reg [PZL_SCNT_W-1:0] target_s24;

  wire [PZL_TED_U_LOW_W-1:0] low_i_s23 = {{PZL_TED_U_CARRY_W{1'b0}}, prod_i_s23[PZL_TED_U_SPLIT-1:0]};
  wire [PZL_TED_U_LOW_W-1:0] low_q_s23 = {{PZL_TED_U_CARRY_W{1'b0}}, prod_q_s23[PZL_TED_U_SPLIT-1:0]};
  wire [PZL_TED_U_LOW_W-1:0] u_half_s23 = (mode_s23 == PZL_MU_ZERO) ? U_HALF_MU0
      : ((mode_s23 == PZL_MU_MINUS1) ? U_HALF_MUM1 : U_HALF_MU1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_TED_U_LOW_W-1:0] low_s23 = low_i_s23 + low_q_s23 + u_half_s23;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s24 <= 1'b0;
    end else begin
      valid_s24 <= valid_s23;
    end
  end

  wire clk_s24;

  pzl_clock_gate u_gate_s24 (
      .clk        (clk),
      .enable     (valid_s23),
      .test_enable(1'b0),
      .gated_clk  (clk_s24)
  );

  always @(posedge clk_s24) begin
    start_s24  <= start_s23;
    slot_s24   <= slot_s23;
    mode_s24   <= mode_s23;
    carry_s24  <= low_s23[PZL_TED_U_LOW_W-1:PZL_TED_U_SPLIT];
    frac_s24   <= low_s23[PZL_TED_U_SPLIT-1:PZL_TED_U_SHIFT_MU1];
    high_i_s24 <= prod_i_s23[PZL_TED_PROD_W-1:PZL_TED_U_SPLIT];
    high_q_s24 <= prod_q_s23[PZL_TED_PROD_W-1:PZL_TED_U_SPLIT];
    target_s24 <= target_s23;
  end

  // high part, shift of the mode and saturation
  localparam [PZL_TED_U_W-1:0] U_MAX = {1'b0, {(PZL_TED_U_W - 1) {1'b1}}};
  localparam [PZL_TED_U_W-1:0] U_MIN = {1'b1, {(PZL_TED_U_W - 1) {1'b0}}};
  localparam U_EXT_W = PZL_TED_U_SUM_W - PZL_TED_U_HIGH_W;
  localparam U_MU0_W = PZL_TED_U_SHIFT_MUM1 - PZL_TED_U_SHIFT_MU0;

  wire [PZL_TED_U_SUM_W-1:0] carry_wide_s24 = {{(PZL_TED_U_SUM_W - PZL_TED_U_CARRY_W) {1'b0}}, carry_s24};
  wire signed [PZL_TED_U_SUM_W-1:0] sum_s24 = {{U_EXT_W{high_i_s24[PZL_TED_U_HIGH_W-1]}}, high_i_s24}
      + {{U_EXT_W{high_q_s24[PZL_TED_U_HIGH_W-1]}}, high_q_s24} + $signed(carry_wide_s24);
  wire sum_sign_s24 = sum_s24[PZL_TED_U_SUM_W-1];
  wire [PZL_TED_U_WIDE_W-1:0] wide_mu1_s24 = {sum_s24, frac_s24};
  wire [PZL_TED_U_WIDE_W-1:0] wide_mu0_s24 = {
    {(PZL_TED_U_FRAC_W - U_MU0_W) {sum_sign_s24}}, sum_s24, frac_s24[PZL_TED_U_FRAC_W-1-:U_MU0_W]
  };
  wire [PZL_TED_U_WIDE_W-1:0] wide_mum1_s24 = {{PZL_TED_U_FRAC_W{sum_sign_s24}}, sum_s24};
  wire [PZL_TED_U_WIDE_W-1:0] wide_s24 = (mode_s24 == PZL_MU_ZERO) ? wide_mu0_s24
      : ((mode_s24 == PZL_MU_MINUS1) ? wide_mum1_s24 : wide_mu1_s24);
  wire wide_high_s24 = ~wide_s24[PZL_TED_U_WIDE_W-1] & (|wide_s24[PZL_TED_U_WIDE_W-2:PZL_TED_U_W-1]);
  wire wide_low_s24 = wide_s24[PZL_TED_U_WIDE_W-1] & ~(&wide_s24[PZL_TED_U_WIDE_W-2:PZL_TED_U_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s25 <= 1'b0;
    end else begin
      valid_s25 <= valid_s24;
    end
  end

  wire clk_s25;

  pzl_clock_gate u_gate_s25 (
      .clk        (clk),
      .enable     (valid_s24),
      .test_enable(1'b0),
      .gated_clk  (clk_s25)
  );

  always @(posedge clk_s25) begin
    start_s25  <= start_s24;
    slot_s25   <= slot_s24;
    u_s25      <= wide_high_s24 ? U_MAX : (wide_low_s24 ? U_MIN : wide_s24[PZL_TED_U_W-1:0]);
    target_s25 <= target_s24;
  end

endmodule
