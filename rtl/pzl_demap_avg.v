module pzl_demap_avg #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            read_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] read_slot,
    input  wire                            valid_d0,
    input  wire [$clog2(NUM_CARRIERS)-1:0] slot_d0,
    input  wire                            restart_d0,
    input  wire [                    15:0] z_i_d0,
    input  wire [                    15:0] z_q_d0,
    input  wire [                     3:0] shift_d0,
    input  wire                            clear_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] clear_slot,
    input  wire [$clog2(NUM_CARRIERS)-1:0] slot_d10,
    output wire [                    24:0] m2_d1,
    output wire [                    37:0] m4_d1,
    output wire [                    14:0] count_d1
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam WRITE_STAGE = PZL_DMP_AVG_WRITE_STAGE;
  localparam M2_LAST_STAGE = 5;
  localparam WEIGHT_LAST_STAGE = 8;

  localparam [PZL_DMP_COUNT_W-1:0] COUNT_MAX = {PZL_DMP_COUNT_W{1'b1}};
  localparam [PZL_DMP_P2_W-1:0] P2_MAX = {PZL_DMP_P2_W{1'b1}};

  localparam DIFF2_W = PZL_DMP_M2_W + 2;
  localparam DIFF4_W = PZL_DMP_M4_W + 2;
  localparam LOW4_W = DIFF4_W / 2;
  localparam HIGH4_W = DIFF4_W - LOW4_W;
  localparam M4_HIGH_W = PZL_DMP_M4_W - LOW4_W;

  reg [WRITE_STAGE:1] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {WRITE_STAGE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[WRITE_STAGE-1:1], valid_d0};
    end
  end

  // one clock gate per stage bank, opened by the token that enters the stage
  wire [WRITE_STAGE:1] stage_load = {valid_pipe[WRITE_STAGE-1:1], valid_d0};
  wire [WRITE_STAGE:1] stage_clk;

  genvar stage;

  generate
    for (stage = 1; stage <= WRITE_STAGE; stage = stage + 1) begin : g_stage_gate
      pzl_clock_gate u_stage_gate (
          .clk        (clk),
          .enable     (stage_load[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

  // averages word, read in the cycle before d0 and written at the end of d10
  wire                        write_d10 = valid_pipe[WRITE_STAGE];
  wire [PZL_DMP_AVG_WORD_W-1:0] word_d0;
  wire [PZL_DMP_AVG_WORD_W-1:0] word_d10;

  pzl_ram_1r1w #(
      .WIDTH(PZL_DMP_AVG_WORD_W),
      .DEPTH(NUM_CARRIERS)
  ) u_average_ram (
      .clk    (clk),
      .rd_en  (read_valid),
      .rd_addr(read_slot),
      .rd_data(word_d0),
      .wr_en  (write_d10),
      .wr_addr(slot_d10),
      .wr_data(word_d10)
  );

  // a clear bit reads as empty averages, the reset state
  reg [NUM_CARRIERS-1:0] word_valid;

  always @(posedge clk or negedge rst_n) begin : valid_block
    integer carrier;
    if (!rst_n) begin
      word_valid <= {NUM_CARRIERS{1'b0}};
    end else begin
      for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
        if (write_d10 && (slot_d10 == carrier[SLOT_W-1:0])) begin
          word_valid[carrier] <= 1'b1;
        end else if (clear_valid && (clear_slot == carrier[SLOT_W-1:0])) begin
          word_valid[carrier] <= 1'b0;
        end
      end
    end
  end

  // d0: a restart empties the averages
  wire empty_d0 = restart_d0 || !word_valid[slot_d0];

  reg [PZL_DMP_ENERGY_W-2:0] square_i_d1;
  reg [PZL_DMP_ENERGY_W-2:0] square_q_d1;
  reg [    PZL_DMP_M2_W-1:0] m2_q;
  reg [    PZL_DMP_M4_W-1:0] m4_q;
  reg [ PZL_DMP_COUNT_W-1:0] count_q;
  reg [ PZL_EST_SHIFT_W-1:0] shift_d1;

  wire signed [PZL_DATA_W-1:0] z_i_signed_d0 = z_i_d0;
  wire signed [PZL_DATA_W-1:0] z_q_signed_d0 = z_q_d0;
  // a square is never negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_DMP_ENERGY_W-1:0] square_i_d0 = z_i_signed_d0 * z_i_signed_d0;
  wire signed [PZL_DMP_ENERGY_W-1:0] square_q_d0 = z_q_signed_d0 * z_q_signed_d0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge stage_clk[1]) begin
    square_i_d1 <= square_i_d0[PZL_DMP_ENERGY_W-2:0];
    square_q_d1 <= square_q_d0[PZL_DMP_ENERGY_W-2:0];
    m2_q        <= empty_d0 ? {PZL_DMP_M2_W{1'b0}} : word_d0[PZL_DMP_AVG_M2_LSB+:PZL_DMP_M2_W];
    m4_q        <= empty_d0 ? {PZL_DMP_M4_W{1'b0}} : word_d0[PZL_DMP_AVG_M4_LSB+:PZL_DMP_M4_W];
    count_q     <= empty_d0 ? {PZL_DMP_COUNT_W{1'b0}} : word_d0[PZL_DMP_AVG_COUNT_LSB+:PZL_DMP_COUNT_W];
    shift_d1    <= shift_d0;
  end

  assign m2_d1    = m2_q;
  assign m4_d1    = m4_q;
  assign count_d1 = count_q;

  // d1: energy and weight
  function [PZL_EST_SHIFT_W-1:0] bit_length;
    input [PZL_DMP_COUNT_W-1:0] value;
    integer bit_index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer bit_count;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bit_length = {PZL_EST_SHIFT_W{1'b0}};
      for (bit_index = 0; bit_index < PZL_DMP_COUNT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_count = bit_index + 1;
          bit_length = bit_count[PZL_EST_SHIFT_W-1:0];
        end
      end
    end
  endfunction

  wire [PZL_EST_SHIFT_W-1:0] count_bits_d1 = bit_length(count_d1);

  reg [PZL_DMP_ENERGY_W-1:0] energy_d2;
  reg [ PZL_EST_SHIFT_W-1:0] weight_d2;
  reg [    PZL_DMP_M2_W-1:0] m2_d2;
  reg [    PZL_DMP_M4_W-1:0] m4_d2;
  wire [PZL_DMP_COUNT_W-1:0] count_pipe[1:WRITE_STAGE];
  wire [PZL_EST_SHIFT_W-1:0] weight_pipe[2:WEIGHT_LAST_STAGE];

  always @(posedge stage_clk[2]) begin
    energy_d2     <= square_i_d1 + square_q_d1;
    weight_d2     <= (count_bits_d1 < shift_d1) ? count_bits_d1 : shift_d1;
    m2_d2         <= m2_q;
    m4_d2         <= m4_q;
  end

  assign count_pipe[1]  = (count_d1 == COUNT_MAX) ? COUNT_MAX : count_d1 + 1'b1;
  assign weight_pipe[2] = weight_d2;

  generate
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin : g_count
      reg [PZL_DMP_COUNT_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= count_pipe[stage-1];
      end

      assign count_pipe[stage] = data_q;
    end

    for (stage = 3; stage <= WEIGHT_LAST_STAGE; stage = stage + 1) begin : g_weight
      reg [PZL_EST_SHIFT_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= weight_pipe[stage-1];
      end

      assign weight_pipe[stage] = data_q;
    end
  endgenerate

  // d2: clamp p2, first difference of M2
  wire [PZL_DMP_P2_W-1:0] p2_d2 = energy_d2[PZL_DMP_ENERGY_W-1] ? P2_MAX
                                 : energy_d2[PZL_DMP_P2_SHIFT+:PZL_DMP_P2_W];

  reg  [        PZL_DMP_P2_W-1:0] p2_d3;
  reg  signed [      DIFF2_W-1:0] m2_difference_d3;
  wire [        PZL_DMP_M2_W-1:0] m2_pipe[2:M2_LAST_STAGE];
  wire [        PZL_DMP_M4_W-1:0] m4_pipe[2:WRITE_STAGE];

  always @(posedge stage_clk[3]) begin
    p2_d3            <= p2_d2;
    m2_difference_d3 <= $signed({2'b00, p2_d2, {PZL_DMP_AVG_FRAC{1'b0}}}) - $signed({2'b00, m2_d2});
  end

  assign m2_pipe[2] = m2_d2;
  assign m4_pipe[2] = m4_d2;

  generate
    for (stage = 3; stage <= M2_LAST_STAGE; stage = stage + 1) begin : g_m2
      reg [PZL_DMP_M2_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= m2_pipe[stage-1];
      end

      assign m2_pipe[stage] = data_q;
    end

    for (stage = 3; stage <= WRITE_STAGE; stage = stage + 1) begin : g_m4
      reg [PZL_DMP_M4_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= m4_pipe[stage-1];
      end

      assign m4_pipe[stage] = data_q;
    end
  endgenerate

  // half of the weight step, so that the averages round instead of drifting down
  function [DIFF4_W-1:0] half_step;
    input [PZL_EST_SHIFT_W-1:0] weight;
    begin
      half_step = (weight == {PZL_EST_SHIFT_W{1'b0}}) ? {DIFF4_W{1'b0}}
                  : ({{(DIFF4_W - 1) {1'b0}}, 1'b1} << (weight - 1'b1));
    end
  endfunction

  // d3: rounded first difference of M2, p4
  wire [PZL_DMP_P4_W-1:0] p4_d3 = p2_d3 * p2_d3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF4_W-1:0] half_step_d3 = half_step(weight_pipe[3]);
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [PZL_DMP_P4_W-1:0] p4_d4;
  reg  signed [DIFF2_W-1:0] m2_rounded_d4;

  always @(posedge stage_clk[4]) begin
    p4_d4         <= p4_d3;
    m2_rounded_d4 <= m2_difference_d3 + $signed(half_step_d3[DIFF2_W-1:0]);
  end

  // d4: weighted step of M2, low half of the M4 difference
  // the 40-bit difference, rounding and sum of M4 each take two stages, low half
  // first, to keep one 32-bit add per stage
  wire [DIFF4_W-1:0] m4_target_d4 = {2'b00, p4_d4, {PZL_DMP_M4_FRAC{1'b0}}};
  wire [DIFF4_W-1:0] m4_current_d4 = {2'b00, m4_pipe[4]};
  wire [LOW4_W:0] m4_low_difference_d4 = {1'b0, m4_target_d4[LOW4_W-1:0]} - {1'b0, m4_current_d4[LOW4_W-1:0]};

  // a step never leaves the range of the average
  /* verilator lint_off UNUSEDSIGNAL */
  reg  signed [DIFF2_W-1:0] m2_step_d5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [ LOW4_W-1:0] m4_low_difference_d5;
  reg                       m4_borrow_d5;
  reg         [HIGH4_W-1:0] m4_target_high_d5;
  reg         [HIGH4_W-1:0] m4_current_high_d5;

  always @(posedge stage_clk[5]) begin
    m2_step_d5           <= m2_rounded_d4 >>> weight_pipe[4];
    m4_low_difference_d5 <= m4_low_difference_d4[LOW4_W-1:0];
    m4_borrow_d5         <= m4_low_difference_d4[LOW4_W];
    m4_target_high_d5    <= m4_target_d4[DIFF4_W-1:LOW4_W];
    m4_current_high_d5   <= m4_current_d4[DIFF4_W-1:LOW4_W];
  end

  // d5: new M2, high half of the M4 difference
  wire [PZL_DMP_M2_W-1:0] m2_next_pipe[5:WRITE_STAGE];
  reg [     DIFF4_W-1:0] m4_difference_d6;

  always @(posedge stage_clk[6]) begin
    m4_difference_d6 <= {m4_target_high_d5 - m4_current_high_d5 - {{(HIGH4_W - 1) {1'b0}}, m4_borrow_d5},
                         m4_low_difference_d5};
  end

  assign m2_next_pipe[5] = m2_pipe[5] + m2_step_d5[PZL_DMP_M2_W-1:0];

  generate
    for (stage = 6; stage <= WRITE_STAGE; stage = stage + 1) begin : g_m2_next
      reg [PZL_DMP_M2_W-1:0] data_q;

      always @(posedge stage_clk[stage]) begin
        data_q <= m2_next_pipe[stage-1];
      end

      assign m2_next_pipe[stage] = data_q;
    end
  endgenerate

  // d6: rounding of the low half, where the half step of at most 2^14 lies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF4_W-1:0] half_step_d6 = half_step(weight_pipe[6]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOW4_W:0] m4_low_rounded_d6 = {1'b0, m4_difference_d6[LOW4_W-1:0]} + {1'b0, half_step_d6[LOW4_W-1:0]};

  reg [ LOW4_W-1:0] m4_low_rounded_d7;
  reg               m4_round_carry_d7;
  reg [HIGH4_W-1:0] m4_difference_high_d7;

  always @(posedge stage_clk[7]) begin
    m4_low_rounded_d7     <= m4_low_rounded_d6[LOW4_W-1:0];
    m4_round_carry_d7     <= m4_low_rounded_d6[LOW4_W];
    m4_difference_high_d7 <= m4_difference_d6[DIFF4_W-1:LOW4_W];
  end

  // d7: rounding of the high half
  reg signed [DIFF4_W-1:0] m4_rounded_d8;

  always @(posedge stage_clk[8]) begin
    m4_rounded_d8 <= {m4_difference_high_d7 + {{(HIGH4_W - 1) {1'b0}}, m4_round_carry_d7}, m4_low_rounded_d7};
  end

  // d8: weighted step of M4
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [DIFF4_W-1:0] m4_step_d9;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge stage_clk[9]) begin
    m4_step_d9 <= m4_rounded_d8 >>> weight_pipe[8];
  end

  // d9: low half of the new M4
  wire [LOW4_W:0] m4_low_next_d9 = {1'b0, m4_pipe[9][LOW4_W-1:0]} + {1'b0, m4_step_d9[LOW4_W-1:0]};

  reg [   LOW4_W-1:0] m4_low_next_d10;
  reg                 m4_sum_carry_d10;
  reg [M4_HIGH_W-1:0] m4_step_high_d10;

  always @(posedge stage_clk[10]) begin
    m4_low_next_d10  <= m4_low_next_d9[LOW4_W-1:0];
    m4_sum_carry_d10 <= m4_low_next_d9[LOW4_W];
    m4_step_high_d10 <= m4_step_d9[PZL_DMP_M4_W-1:LOW4_W];
  end

  // d10: high half of the new M4, write back
  wire [M4_HIGH_W-1:0] m4_high_next_d10 =
      m4_pipe[10][PZL_DMP_M4_W-1:LOW4_W] + m4_step_high_d10 + {{(M4_HIGH_W - 1) {1'b0}}, m4_sum_carry_d10};

  assign word_d10 = {count_pipe[WRITE_STAGE], {m4_high_next_d10, m4_low_next_d10}, m2_next_pipe[WRITE_STAGE]};

endmodule
