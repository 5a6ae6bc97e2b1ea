module pzl_cordic #(
    parameter DATA_W = 16,
    parameter ITERATIONS = 16,
    parameter VEC_FRAC = 6,
    parameter ROT_W = 25,
    parameter ROT_FRAC = 10,
    parameter ROT_START = 5094007
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     in_valid,
    input  wire signed [DATA_W-1:0] in_i,
    input  wire signed [DATA_W-1:0] in_q,
    output wire                     out_valid,
    output reg signed  [DATA_W-1:0] out_i,
    output reg signed  [DATA_W-1:0] out_q
);

  localparam FOLD_W = DATA_W + 1;
  localparam SHIFT_W = $clog2(FOLD_W + 1);
  localparam VEC_W = FOLD_W + 2 + VEC_FRAC;
  localparam ROUND_W = ROT_W - ROT_FRAC;
  localparam LATENCY = ITERATIONS + 3;
  localparam FIRST_ITER = 3;

  localparam signed [ROT_W-1:0] ROT_POSITIVE = ROT_START;
  localparam signed [ROT_W-1:0] ROT_NEGATIVE = -ROT_START;
  localparam signed [ROT_W-1:0] ROT_HALF = 1 << (ROT_FRAC - 1);

  reg [LATENCY:1] valid_pipe;
  wire [LATENCY-1:0] valid_stage = {valid_pipe[LATENCY-1:1], in_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LATENCY{1'b0}};
    end else begin
      valid_pipe <= valid_stage;
    end
  end

  assign out_valid = valid_pipe[LATENCY];

  // fold into the right half-plane
  wire signed [FOLD_W-1:0] wide_i = {in_i[DATA_W-1], in_i};
  wire signed [FOLD_W-1:0] wide_q = {in_q[DATA_W-1], in_q};
  wire fold_in = in_i[DATA_W-1];

  reg fold_s1;
  reg zero_s1;
  reg signed [FOLD_W-1:0] a_s1;
  reg signed [FOLD_W-1:0] b_s1;

  always @(posedge clk) begin
    if (valid_stage[0]) begin
      fold_s1 <= fold_in;
      zero_s1 <= (in_i == {DATA_W{1'b0}}) && (in_q == {DATA_W{1'b0}});
      a_s1    <= fold_in ? -wide_i : wide_i;
      b_s1    <= fold_in ? -wide_q : wide_q;
    end
  end

  // common left shift that fills the range
  /* verilator lint_off UNUSEDSIGNAL */
  function [SHIFT_W-1:0] fill_shift;
    input [FOLD_W-1:0] value;
    integer bit_index;
    integer shift;
    begin
      fill_shift = FOLD_W - 1;
      for (bit_index = 0; bit_index < FOLD_W - 1; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          shift = FOLD_W - 2 - bit_index;
          fill_shift = shift[SHIFT_W-1:0];
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [FOLD_W-1:0] span_s1 = a_s1 | (b_s1 ^ {FOLD_W{b_s1[FOLD_W-1]}});
  wire [SHIFT_W-1:0] shift_s1 = fill_shift(span_s1);
  wire signed [FOLD_W-1:0] a_shifted_s1 = a_s1 <<< shift_s1;
  wire signed [FOLD_W-1:0] b_shifted_s1 = b_s1 <<< shift_s1;

  reg fold_s2;
  reg zero_s2;
  reg signed [VEC_W-1:0] x_s2;
  reg signed [VEC_W-1:0] y_s2;

  always @(posedge clk) begin
    if (valid_stage[1]) begin
      fold_s2 <= fold_s1;
      zero_s2 <= zero_s1;
      x_s2    <= {{2{a_shifted_s1[FOLD_W-1]}}, a_shifted_s1, {VEC_FRAC{1'b0}}};
      y_s2    <= {{2{b_shifted_s1[FOLD_W-1]}}, b_shifted_s1, {VEC_FRAC{1'b0}}};
    end
  end

  // vectoring and matching rotation, one iteration per stage
  // x of the last iteration has no reader
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VEC_W*ITERATIONS-1:0] x_pipe;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VEC_W*ITERATIONS-1:0] y_pipe;
  wire [ROT_W*(ITERATIONS+1)-1:0] p_pipe;
  wire [ROT_W*(ITERATIONS+1)-1:0] q_pipe;
  wire [ITERATIONS:0] zero_pipe;

  assign x_pipe[0+:VEC_W] = x_s2;
  assign y_pipe[0+:VEC_W] = y_s2;
  assign p_pipe[0+:ROT_W] = fold_s2 ? ROT_NEGATIVE : ROT_POSITIVE;
  assign q_pipe[0+:ROT_W] = {ROT_W{1'b0}};
  assign zero_pipe[0] = zero_s2;

  genvar iter;
  generate
    for (iter = 0; iter < ITERATIONS; iter = iter + 1) begin : g_iter
      wire signed [VEC_W-1:0] y_in = y_pipe[iter*VEC_W+:VEC_W];
      wire signed [ROT_W-1:0] p_in = p_pipe[iter*ROT_W+:ROT_W];
      wire signed [ROT_W-1:0] q_in = q_pipe[iter*ROT_W+:ROT_W];
      wire signed [ROT_W-1:0] p_step = p_in >>> iter;
      wire signed [ROT_W-1:0] q_step = q_in >>> iter;
      wire above = ~y_in[VEC_W-1];

      reg signed [ROT_W-1:0] p_q;
      reg signed [ROT_W-1:0] q_q;
      reg zero_q;

      always @(posedge clk) begin
        if (valid_stage[FIRST_ITER-1+iter]) begin
          p_q    <= above ? p_in - q_step : p_in + q_step;
          q_q    <= above ? q_in + p_step : q_in - p_step;
          zero_q <= zero_pipe[iter];
        end
      end

      assign p_pipe[(iter+1)*ROT_W+:ROT_W] = p_q;
      assign q_pipe[(iter+1)*ROT_W+:ROT_W] = q_q;
      assign zero_pipe[iter+1] = zero_q;

      // the last iteration only needs the sign of y
      if (iter < ITERATIONS - 1) begin : g_vector
        wire signed [VEC_W-1:0] x_in = x_pipe[iter*VEC_W+:VEC_W];
        wire signed [VEC_W-1:0] x_step = x_in >>> iter;
        wire signed [VEC_W-1:0] y_step = y_in >>> iter;

        reg signed [VEC_W-1:0] x_q;
        reg signed [VEC_W-1:0] y_q;

        always @(posedge clk) begin
          if (valid_stage[FIRST_ITER-1+iter]) begin
            x_q <= above ? x_in + y_step : x_in - y_step;
            y_q <= above ? y_in - x_step : y_in + x_step;
          end
        end

        assign x_pipe[(iter+1)*VEC_W+:VEC_W] = x_q;
        assign y_pipe[(iter+1)*VEC_W+:VEC_W] = y_q;
      end
    end
  endgenerate

  // round to the output format
  wire signed [ROT_W-1:0] p_last = p_pipe[ITERATIONS*ROT_W+:ROT_W];
  wire signed [ROT_W-1:0] q_last = q_pipe[ITERATIONS*ROT_W+:ROT_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ROT_W-1:0] p_round = p_last + ROT_HALF;
  wire signed [ROT_W-1:0] q_round = q_last + ROT_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (valid_stage[LATENCY-1]) begin
      out_i <= zero_pipe[ITERATIONS] ? {DATA_W{1'b0}} : {{(DATA_W - ROUND_W) {p_round[ROT_W-1]}}, p_round[ROT_W-1:ROT_FRAC]};
      out_q <= zero_pipe[ITERATIONS] ? {DATA_W{1'b0}} : {{(DATA_W - ROUND_W) {q_round[ROT_W-1]}}, q_round[ROT_W-1:ROT_FRAC]};
    end
  end

endmodule
