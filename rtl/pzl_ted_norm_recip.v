module pzl_ted_norm_recip (
    clk,
    rst_n,
    in_valid,
    in_i,
    in_q,
    in_rho,
    out_valid,
    out_i,
    out_q
);

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam LOGIC_STAGES = 12;
  localparam HOLD_STAGES = PZL_TED_NORM_LAT - LOGIC_STAGES;
  localparam SAMPLE_W = 2 * PZL_DATA_W;
  localparam SQUARE_W = 2 * PZL_DATA_W;
  localparam CLAMP_W = PZL_TED_RHO_W + PZL_TED_RHO_SHIFT;
  localparam SEED_DEPTH = 1 << PZL_TED_SEED_INDEX_W;
  localparam SEED_LSB = PZL_TED_POW_W - 1 - PZL_TED_SEED_INDEX_W;
  localparam ERROR_W = PZL_TED_MANT_W + PZL_TED_SEED_W;
  localparam PROD_W = PZL_DATA_W + PZL_TED_SEED_W + 1;
  localparam SCALE_W = $clog2(PZL_TED_RECIP_SCALE);
  localparam CLIP_W = PZL_DATA_W + 3;
  localparam ROUND_W = CLIP_W + 1;
  localparam [PZL_TED_ZCOUNT_W-1:0] SHIFT_LIMIT = PZL_TED_RECIP_SCALE - 1;
  localparam [PZL_TED_MANT_W:0] TWO = 1 << PZL_TED_MANT_W;

  localparam signed [CLIP_W-1:0] CLIP_MAX = {1'b0, {(CLIP_W - 1) {1'b1}}};
  localparam signed [CLIP_W-1:0] CLIP_MIN = {1'b1, {(CLIP_W - 1) {1'b0}}};
  localparam signed [PZL_DATA_W-1:0] DATA_MAX = {1'b0, {(PZL_DATA_W - 1) {1'b1}}};
  localparam signed [PZL_DATA_W-1:0] DATA_MIN = {1'b1, {(PZL_DATA_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire signed [PZL_DATA_W-1:0] in_i;
  input wire signed [PZL_DATA_W-1:0] in_q;
  input wire [PZL_TED_RHO_W-1:0] in_rho;
  output wire out_valid;
  output wire signed [PZL_DATA_W-1:0] out_i;
  output wire signed [PZL_DATA_W-1:0] out_q;

  reg [PZL_TED_NORM_LAT:1] valid_pipe;
  wire [PZL_TED_NORM_LAT-1:0] valid_stage = {valid_pipe[PZL_TED_NORM_LAT-1:1], in_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {PZL_TED_NORM_LAT{1'b0}};
    end else begin
      valid_pipe <= valid_stage;
    end
  end

  assign out_valid = valid_pipe[PZL_TED_NORM_LAT];

  // squares
  reg zero_r1;
  reg signed [PZL_DATA_W-1:0] i_r1;
  reg signed [PZL_DATA_W-1:0] q_r1;
  reg [PZL_TED_RHO_W-1:0] rho_r1;
  reg [SQUARE_W-1:0] square_i_r1;
  reg [SQUARE_W-1:0] square_q_r1;

  always @(posedge clk) begin
    if (valid_stage[0]) begin
      zero_r1     <= (in_i == {PZL_DATA_W{1'b0}}) && (in_q == {PZL_DATA_W{1'b0}});
      i_r1        <= in_i;
      q_r1        <= in_q;
      rho_r1      <= in_rho;
      square_i_r1 <= in_i * in_i;
      square_q_r1 <= in_q * in_q;
    end
  end

  // power
  reg zero_r2;
  reg signed [PZL_DATA_W-1:0] i_r2;
  reg signed [PZL_DATA_W-1:0] q_r2;
  reg [PZL_TED_RHO_W-1:0] rho_r2;
  reg [PZL_TED_POW_W-1:0] power_r2;

  always @(posedge clk) begin
    if (valid_stage[1]) begin
      zero_r2  <= zero_r1;
      i_r2     <= i_r1;
      q_r2     <= q_r1;
      rho_r2   <= rho_r1;
      power_r2 <= square_i_r1 + square_q_r1;
    end
  end

  // clamp
  wire [PZL_TED_POW_W-1:0] clamp_r2 = {{(PZL_TED_POW_W - CLAMP_W) {1'b0}}, rho_r2, {PZL_TED_RHO_SHIFT{1'b0}}};

  reg zero_r3;
  reg signed [PZL_DATA_W-1:0] i_r3;
  reg signed [PZL_DATA_W-1:0] q_r3;
  reg [PZL_TED_POW_W-1:0] denom_r3;

  always @(posedge clk) begin
    if (valid_stage[2]) begin
      zero_r3  <= zero_r2;
      i_r3     <= i_r2;
      q_r3     <= q_r2;
      denom_r3 <= (power_r2 < clamp_r2) ? clamp_r2 : power_r2;
    end
  end

  // leading zeros
  /* verilator lint_off UNUSEDSIGNAL */
  function [PZL_TED_ZCOUNT_W-1:0] leading_zeros;
    input [PZL_TED_POW_W-1:0] value;
    integer bit_index;
    integer count;
    begin
      leading_zeros = {PZL_TED_ZCOUNT_W{1'b1}};
      for (bit_index = 0; bit_index < PZL_TED_POW_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          count = PZL_TED_POW_W - 1 - bit_index;
          leading_zeros = count[PZL_TED_ZCOUNT_W-1:0];
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg zero_r4;
  reg signed [PZL_DATA_W-1:0] i_r4;
  reg signed [PZL_DATA_W-1:0] q_r4;
  reg [PZL_TED_POW_W-1:0] denom_r4;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r4;

  always @(posedge clk) begin
    if (valid_stage[3]) begin
      zero_r4   <= zero_r3;
      i_r4      <= i_r3;
      q_r4      <= q_r3;
      denom_r4  <= denom_r3;
      zcount_r4 <= leading_zeros(denom_r3);
    end
  end

  // normalize
  reg zero_r5;
  reg signed [PZL_DATA_W-1:0] i_r5;
  reg signed [PZL_DATA_W-1:0] q_r5;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r5;
  reg [PZL_TED_POW_W-1:0] mant_r5;

  always @(posedge clk) begin
    if (valid_stage[4]) begin
      zero_r5   <= zero_r4;
      i_r5      <= i_r4;
      q_r5      <= q_r4;
      zcount_r5 <= zcount_r4;
      mant_r5   <= denom_r4 << zcount_r4;
    end
  end

  // seed table, the rounded reciprocal of the middle of each interval
  /* verilator lint_off UNUSEDSIGNAL */
  function [PZL_TED_SEED_W-1:0] seed_value;
    input integer index;
    integer divisor;
    integer quotient;
    begin
      divisor = 2 * (SEED_DEPTH * 2 + 1 + 2 * index);
      quotient = ((1 << (PZL_TED_RECIP_FRAC + PZL_TED_SEED_INDEX_W + 2)) + divisor / 2) / divisor;
      seed_value = quotient[PZL_TED_SEED_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [PZL_TED_SEED_W-1:0] seed_table[0:SEED_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < SEED_DEPTH; entry = entry + 1) begin : g_seed
      assign seed_table[entry] = seed_value(entry);
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_TED_POW_W-1:0] mant_bits_r5 = mant_r5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PZL_TED_SEED_INDEX_W-1:0] seed_index_r5 = mant_bits_r5[SEED_LSB+:PZL_TED_SEED_INDEX_W];

  reg zero_r6;
  reg signed [PZL_DATA_W-1:0] i_r6;
  reg signed [PZL_DATA_W-1:0] q_r6;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r6;
  reg [PZL_TED_SEED_W-1:0] seed_r6;
  reg [PZL_TED_MANT_W-1:0] mant_r6;

  always @(posedge clk) begin
    if (valid_stage[5]) begin
      zero_r6   <= zero_r5;
      i_r6      <= i_r5;
      q_r6      <= q_r5;
      zcount_r6 <= zcount_r5;
      seed_r6   <= seed_table[seed_index_r5];
      mant_r6   <= mant_bits_r5[PZL_TED_POW_W-1-:PZL_TED_MANT_W];
    end
  end

  // newton-raphson step, mant * seed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ERROR_W-1:0] check_r6 = mant_r6 * seed_r6;
  /* verilator lint_on UNUSEDSIGNAL */

  reg zero_r7;
  reg signed [PZL_DATA_W-1:0] i_r7;
  reg signed [PZL_DATA_W-1:0] q_r7;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r7;
  reg [PZL_TED_SEED_W-1:0] seed_r7;
  reg [PZL_TED_MANT_W-1:0] check_r7;

  always @(posedge clk) begin
    if (valid_stage[6]) begin
      zero_r7   <= zero_r6;
      i_r7      <= i_r6;
      q_r7      <= q_r6;
      zcount_r7 <= zcount_r6;
      seed_r7   <= seed_r6;
      check_r7  <= check_r6[ERROR_W-1-:PZL_TED_MANT_W];
    end
  end

  // newton-raphson step, 2 - mant * seed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PZL_TED_MANT_W:0] correction_r7 = TWO - {1'b0, check_r7};
  /* verilator lint_on UNUSEDSIGNAL */

  reg zero_r8;
  reg signed [PZL_DATA_W-1:0] i_r8;
  reg signed [PZL_DATA_W-1:0] q_r8;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r8;
  reg [PZL_TED_SEED_W-1:0] seed_r8;
  reg [PZL_TED_MANT_W-1:0] correction_r8;

  always @(posedge clk) begin
    if (valid_stage[7]) begin
      zero_r8       <= zero_r7;
      i_r8          <= i_r7;
      q_r8          <= q_r7;
      zcount_r8     <= zcount_r7;
      seed_r8       <= seed_r7;
      correction_r8 <= correction_r7[PZL_TED_MANT_W-1:0];
    end
  end

  // newton-raphson step, seed * (2 - mant * seed)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ERROR_W-1:0] refined_r8 = seed_r8 * correction_r8;
  /* verilator lint_on UNUSEDSIGNAL */

  reg zero_r9;
  reg signed [PZL_DATA_W-1:0] i_r9;
  reg signed [PZL_DATA_W-1:0] q_r9;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r9;
  reg [PZL_TED_SEED_W-1:0] recip_r9;

  always @(posedge clk) begin
    if (valid_stage[8]) begin
      zero_r9   <= zero_r8;
      i_r9      <= i_r8;
      q_r9      <= q_r8;
      zcount_r9 <= zcount_r8;
      recip_r9  <= refined_r8[PZL_TED_RECIP_FRAC+:PZL_TED_SEED_W];
    end
  end

  // products with x
  wire signed [PZL_TED_SEED_W:0] recip_signed_r9 = {1'b0, recip_r9};

  reg zero_r10;
  reg [PZL_TED_ZCOUNT_W-1:0] zcount_r10;
  reg signed [PROD_W-1:0] prod_i_r10;
  reg signed [PROD_W-1:0] prod_q_r10;

  always @(posedge clk) begin
    if (valid_stage[9]) begin
      zero_r10   <= zero_r9;
      zcount_r10 <= zcount_r9;
      prod_i_r10 <= i_r9 * recip_signed_r9;
      prod_q_r10 <= q_r9 * recip_signed_r9;
    end
  end

  // undo the normalization, one bit kept for rounding
  function signed [CLIP_W-1:0] scale_clip;
    input signed [PROD_W-1:0] product;
    input [PZL_TED_ZCOUNT_W-1:0] zcount;
    reg [SCALE_W-1:0] shift;
    reg signed [PROD_W-1:0] shifted;
    reg in_range;
    begin
      shift = SHIFT_LIMIT[SCALE_W-1:0] - zcount[SCALE_W-1:0];
      shifted = product >>> shift;
      in_range = (&shifted[PROD_W-1:CLIP_W-1]) | ~(|shifted[PROD_W-1:CLIP_W-1]);
      if (zcount > SHIFT_LIMIT) begin
        // the gain is at least 2^16 here, so every non-zero product saturates
        scale_clip = (product == {PROD_W{1'b0}}) ? {CLIP_W{1'b0}} : (product[PROD_W-1] ? CLIP_MIN : CLIP_MAX);
      end else if (in_range) begin
        scale_clip = shifted[CLIP_W-1:0];
      end else begin
        scale_clip = shifted[PROD_W-1] ? CLIP_MIN : CLIP_MAX;
      end
    end
  endfunction

  reg zero_r11;
  reg signed [CLIP_W-1:0] scaled_i_r11;
  reg signed [CLIP_W-1:0] scaled_q_r11;

  always @(posedge clk) begin
    if (valid_stage[10]) begin
      zero_r11     <= zero_r10;
      scaled_i_r11 <= scale_clip(prod_i_r10, zcount_r10);
      scaled_q_r11 <= scale_clip(prod_q_r10, zcount_r10);
    end
  end

  // round and saturate
  function signed [PZL_DATA_W-1:0] round_sat;
    input signed [CLIP_W-1:0] value;
    reg signed [ROUND_W-1:0] sum;
    begin
      sum = {value[CLIP_W-1], value} + 1'b1;
      if (!sum[ROUND_W-1] && (|sum[ROUND_W-2:PZL_DATA_W])) begin
        round_sat = DATA_MAX;
      end else if (sum[ROUND_W-1] && !(&sum[ROUND_W-2:PZL_DATA_W])) begin
        round_sat = DATA_MIN;
      end else begin
        round_sat = sum[PZL_DATA_W:1];
      end
    end
  endfunction

  reg [SAMPLE_W-1:0] norm_r12;

  always @(posedge clk) begin
    if (valid_stage[11]) begin
      norm_r12 <= zero_r11 ? {SAMPLE_W{1'b0}} : {round_sat(scaled_i_r11), round_sat(scaled_q_r11)};
    end
  end

  // hold to the common normalizer depth
  wire [SAMPLE_W*(HOLD_STAGES+1)-1:0] hold_pipe;

  assign hold_pipe[0+:SAMPLE_W] = norm_r12;

  genvar stage;
  generate
    for (stage = 0; stage < HOLD_STAGES; stage = stage + 1) begin : g_hold
      reg [SAMPLE_W-1:0] norm_q;

      always @(posedge clk) begin
        if (valid_stage[LOGIC_STAGES+stage]) begin
          norm_q <= hold_pipe[stage*SAMPLE_W+:SAMPLE_W];
        end
      end

      assign hold_pipe[(stage+1)*SAMPLE_W+:SAMPLE_W] = norm_q;
    end
  endgenerate

  assign out_i = hold_pipe[HOLD_STAGES*SAMPLE_W+PZL_DATA_W+:PZL_DATA_W];
  assign out_q = hold_pipe[HOLD_STAGES*SAMPLE_W+:PZL_DATA_W];

endmodule
