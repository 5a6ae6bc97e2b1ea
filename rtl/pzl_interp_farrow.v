module pzl_interp_farrow (
    clk,
    rst_n,
    strobe_s1,
    sample_a_s1,
    sample_b_s1,
    sample_c_s1,
    sample_d_s1,
    mu_s2,
    interp_s10
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire strobe_s1;
  input wire signed [PZL_DATA_W-1:0] sample_a_s1;
  input wire signed [PZL_DATA_W-1:0] sample_b_s1;
  input wire signed [PZL_DATA_W-1:0] sample_c_s1;
  input wire signed [PZL_DATA_W-1:0] sample_d_s1;
  input wire [PZL_ITP_FMU_W-1:0] mu_s2;
  output reg signed [PZL_DATA_W-1:0] interp_s10;

  localparam TAP_PRODUCT_W = PZL_ITP_COEF_W + PZL_ITP_HORNER_SHIFT;
  localparam HIGH_W = PZL_ITP_PRODUCT_W - PZL_ITP_OUT_SHIFT;
  localparam SAMPLE_EXT_W = HIGH_W - PZL_DATA_W;

  localparam signed [PZL_DATA_W-1:0] DATA_MAX = {1'b0, {(PZL_DATA_W - 1) {1'b1}}};
  localparam signed [PZL_DATA_W-1:0] DATA_MIN = {1'b1, {(PZL_DATA_W - 1) {1'b0}}};
  localparam signed [HIGH_W-1:0] Y_MAX = {{SAMPLE_EXT_W{1'b0}}, DATA_MAX};
  localparam signed [HIGH_W-1:0] Y_MIN = {{SAMPLE_EXT_W{1'b1}}, DATA_MIN};

  localparam [PZL_ITP_COEF_W-PZL_ITP_FMU_W-1:0] MU_PAD = 0;

  localparam signed [TAP_PRODUCT_W-1:0] TAP_ROUND = 1 <<< (PZL_ITP_HORNER_SHIFT - 1);
  localparam signed [PZL_ITP_PRODUCT_W-1:0] HORNER_ROUND = 1 <<< (PZL_ITP_HORNER_SHIFT - 1);
  localparam signed [PZL_ITP_PRODUCT_W-1:0] OUT_ROUND = 1 <<< (PZL_ITP_OUT_SHIFT - 1);

  function digits_match;
    input [PZL_ITP_TAP_W-1:0] plus;
    input [PZL_ITP_TAP_W-1:0] minus;
    input signed [PZL_ITP_TAP_W-1:0] tap;
    begin
      digits_match = ({1'b0, plus} - {1'b0, minus}) == {tap[PZL_ITP_TAP_W-1], tap};
    end
  endfunction

  // the adds of zero digits fold away, so only the set digits cost an adder row
  function signed [TAP_PRODUCT_W-1:0] shift_add;
    input signed [PZL_ITP_DIFF_W-1:0] value;
    input [PZL_ITP_TAP_W-1:0] plus;
    input [PZL_ITP_TAP_W-1:0] minus;
    reg signed [TAP_PRODUCT_W-1:0] value_wide;
    integer digit;
    begin
      value_wide = {{(TAP_PRODUCT_W - PZL_ITP_DIFF_W) {value[PZL_ITP_DIFF_W-1]}}, value};
      shift_add  = {TAP_PRODUCT_W{1'b0}};
      for (digit = 0; digit < PZL_ITP_TAP_W; digit = digit + 1) begin
        if (plus[digit]) shift_add = shift_add + (value_wide <<< digit);
        if (minus[digit]) shift_add = shift_add - (value_wide <<< digit);
      end
    end
  endfunction

  // tap check
  generate
    if (!digits_match(PZL_ITP_C3_DA_PLUS, PZL_ITP_C3_DA_MINUS, PZL_ITP_C3_DA)
        || !digits_match(PZL_ITP_C3_BC_PLUS, PZL_ITP_C3_BC_MINUS, PZL_ITP_C3_BC)
        || !digits_match(PZL_ITP_C2_A_PLUS, PZL_ITP_C2_A_MINUS, PZL_ITP_C2_A)
        || !digits_match(PZL_ITP_C2_B_PLUS, PZL_ITP_C2_B_MINUS, PZL_ITP_C2_B)
        || !digits_match(PZL_ITP_C2_C_PLUS, PZL_ITP_C2_C_MINUS, PZL_ITP_C2_C)
        || !digits_match(PZL_ITP_C2_D_PLUS, PZL_ITP_C2_D_MINUS, PZL_ITP_C2_D)) begin : g_invalid_taps
      $error("signed digits of the Farrow taps do not match the taps");
      // the missing module stops tools that demote $error to a warning
      pzl_interp_farrow_signed_digits_must_match_the_taps u_invalid_taps ();
    end
  endgenerate

  // stage enables
  reg [PZL_ITP_LAT-1:2] strobe_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_pipe <= {(PZL_ITP_LAT - 2) {1'b0}};
    end else begin
      strobe_pipe <= {strobe_pipe[PZL_ITP_LAT-2:2], strobe_s1};
    end
  end

  // mu delay line
  reg [PZL_ITP_FMU_W-1:0] mu_s3;
  reg [PZL_ITP_FMU_W-1:0] mu_s4;
  reg [PZL_ITP_FMU_W-1:0] mu_s5;
  reg [PZL_ITP_FMU_W-1:0] mu_s6;
  reg [PZL_ITP_FMU_W-1:0] mu_s7;
  reg [PZL_ITP_FMU_W-1:0] mu_s8;

  always @(posedge clk) begin
    if (strobe_pipe[2]) mu_s3 <= mu_s2;
    if (strobe_pipe[3]) mu_s4 <= mu_s3;
    if (strobe_pipe[4]) mu_s5 <= mu_s4;
    if (strobe_pipe[5]) mu_s6 <= mu_s5;
    if (strobe_pipe[6]) mu_s7 <= mu_s6;
    if (strobe_pipe[7]) mu_s8 <= mu_s7;
  end

  wire signed [PZL_ITP_COEF_W-1:0] mu_signed_s4 = $signed({MU_PAD, mu_s4});
  wire signed [PZL_ITP_COEF_W-1:0] mu_signed_s6 = $signed({MU_PAD, mu_s6});
  wire signed [PZL_ITP_COEF_W-1:0] mu_signed_s8 = $signed({MU_PAD, mu_s8});

  // sample differences
  reg signed [PZL_ITP_DIFF_W-1:0] diff_da_s2;
  reg signed [PZL_ITP_DIFF_W-1:0] diff_bc_s2;
  reg signed [PZL_ITP_DIFF_W-1:0] diff_cb_s2;
  reg signed [PZL_DATA_W-1:0] sample_a_s2;
  reg signed [PZL_DATA_W-1:0] sample_b_s2;
  reg signed [PZL_DATA_W-1:0] sample_c_s2;
  reg signed [PZL_DATA_W-1:0] sample_d_s2;

  always @(posedge clk) begin
    if (strobe_s1) begin
      diff_da_s2  <= sample_d_s1 - sample_a_s1;
      diff_bc_s2  <= sample_b_s1 - sample_c_s1;
      diff_cb_s2  <= sample_c_s1 - sample_b_s1;
      sample_a_s2 <= sample_a_s1;
      sample_b_s2 <= sample_b_s1;
      sample_c_s2 <= sample_c_s1;
      sample_d_s2 <= sample_d_s1;
    end
  end

  // c3 and c2 from the constant taps
  wire signed [PZL_ITP_DIFF_W-1:0] sample_a_wide_s2 = {sample_a_s2[PZL_DATA_W-1], sample_a_s2};
  wire signed [PZL_ITP_DIFF_W-1:0] sample_b_wide_s2 = {sample_b_s2[PZL_DATA_W-1], sample_b_s2};
  wire signed [PZL_ITP_DIFF_W-1:0] sample_c_wide_s2 = {sample_c_s2[PZL_DATA_W-1], sample_c_s2};
  wire signed [PZL_ITP_DIFF_W-1:0] sample_d_wide_s2 = {sample_d_s2[PZL_DATA_W-1], sample_d_s2};

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TAP_PRODUCT_W-1:0] c3_product_s2 =
      shift_add(diff_da_s2, PZL_ITP_C3_DA_PLUS, PZL_ITP_C3_DA_MINUS)
      + shift_add(diff_bc_s2, PZL_ITP_C3_BC_PLUS, PZL_ITP_C3_BC_MINUS) + TAP_ROUND;
  wire signed [TAP_PRODUCT_W-1:0] c2_product_s2 =
      shift_add(sample_a_wide_s2, PZL_ITP_C2_A_PLUS, PZL_ITP_C2_A_MINUS)
      + shift_add(sample_b_wide_s2, PZL_ITP_C2_B_PLUS, PZL_ITP_C2_B_MINUS)
      + shift_add(sample_c_wide_s2, PZL_ITP_C2_C_PLUS, PZL_ITP_C2_C_MINUS)
      + shift_add(sample_d_wide_s2, PZL_ITP_C2_D_PLUS, PZL_ITP_C2_D_MINUS) + TAP_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PZL_ITP_COEF_W-1:0] c3_s3;
  reg signed [PZL_ITP_COEF_W-1:0] c2_s3;
  reg signed [PZL_ITP_DIFF_W-1:0] diff_cb_s3;
  reg signed [PZL_DATA_W-1:0] sample_b_s3;

  always @(posedge clk) begin
    if (strobe_pipe[2]) begin
      c3_s3       <= c3_product_s2[TAP_PRODUCT_W-1:PZL_ITP_HORNER_SHIFT];
      c2_s3       <= c2_product_s2[TAP_PRODUCT_W-1:PZL_ITP_HORNER_SHIFT];
      diff_cb_s3  <= diff_cb_s2;
      sample_b_s3 <= sample_b_s2;
    end
  end

  // c1 partial sum, which wraps harmlessly because c1 fits
  wire signed [PZL_ITP_COEF_W-1:0] diff_cb_twice_s3 =
      {{(PZL_ITP_COEF_W - PZL_ITP_DIFF_W - 1) {diff_cb_s3[PZL_ITP_DIFF_W-1]}}, diff_cb_s3, 1'b0};

  reg signed [PZL_ITP_COEF_W-1:0] c3_s4;
  reg signed [PZL_ITP_COEF_W-1:0] c2_s4;
  reg signed [PZL_ITP_COEF_W-1:0] partial_c1_s4;
  reg signed [PZL_DATA_W-1:0] sample_b_s4;

  always @(posedge clk) begin
    if (strobe_pipe[3]) begin
      c3_s4         <= c3_s3;
      c2_s4         <= c2_s3;
      partial_c1_s4 <= diff_cb_twice_s3 - c2_s3;
      sample_b_s4   <= sample_b_s3;
    end
  end

  // c1 and c3 * mu
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_ITP_PRODUCT_W-1:0] product3_s4 = c3_s4 * mu_signed_s4 + HORNER_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PZL_ITP_COEF_W-1:0] product3_high_s5;
  reg signed [PZL_ITP_COEF_W-1:0] c2_s5;
  reg signed [PZL_ITP_COEF_W-1:0] c1_s5;
  reg signed [PZL_DATA_W-1:0] sample_b_s5;

  always @(posedge clk) begin
    if (strobe_pipe[4]) begin
      product3_high_s5 <= product3_s4[PZL_ITP_COEF_W+PZL_ITP_HORNER_SHIFT-1:PZL_ITP_HORNER_SHIFT];
      c2_s5            <= c2_s4;
      c1_s5            <= partial_c1_s4 - c3_s4;
      sample_b_s5      <= sample_b_s4;
    end
  end

  // h2
  reg signed [PZL_ITP_COEF_W-1:0] h2_s6;
  reg signed [PZL_ITP_COEF_W-1:0] c1_s6;
  reg signed [PZL_DATA_W-1:0] sample_b_s6;

  always @(posedge clk) begin
    if (strobe_pipe[5]) begin
      h2_s6       <= product3_high_s5 + c2_s5;
      c1_s6       <= c1_s5;
      sample_b_s6 <= sample_b_s5;
    end
  end

  // h2 * mu
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_ITP_PRODUCT_W-1:0] product2_s6 = h2_s6 * mu_signed_s6 + HORNER_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PZL_ITP_COEF_W-1:0] product2_high_s7;
  reg signed [PZL_ITP_COEF_W-1:0] c1_s7;
  reg signed [PZL_DATA_W-1:0] sample_b_s7;

  always @(posedge clk) begin
    if (strobe_pipe[6]) begin
      product2_high_s7 <= product2_s6[PZL_ITP_COEF_W+PZL_ITP_HORNER_SHIFT-1:PZL_ITP_HORNER_SHIFT];
      c1_s7            <= c1_s6;
      sample_b_s7      <= sample_b_s6;
    end
  end

  // h1, which wraps harmlessly like c1
  reg signed [PZL_ITP_COEF_W-1:0] h1_s8;
  reg signed [PZL_DATA_W-1:0] sample_b_s8;

  always @(posedge clk) begin
    if (strobe_pipe[7]) begin
      h1_s8       <= product2_high_s7 + c1_s7;
      sample_b_s8 <= sample_b_s7;
    end
  end

  // h1 * mu
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PZL_ITP_PRODUCT_W-1:0] product1_s8 = h1_s8 * mu_signed_s8 + OUT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [HIGH_W-1:0] product1_high_s9;
  reg signed [PZL_DATA_W-1:0] sample_b_s9;

  always @(posedge clk) begin
    if (strobe_pipe[8]) begin
      product1_high_s9 <= product1_s8[PZL_ITP_PRODUCT_W-1:PZL_ITP_OUT_SHIFT];
      sample_b_s9      <= sample_b_s8;
    end
  end

  // add b, saturate
  wire signed [HIGH_W-1:0] sample_b_wide_s9 =
      {{SAMPLE_EXT_W{sample_b_s9[PZL_DATA_W-1]}}, sample_b_s9};
  wire signed [HIGH_W-1:0] y_wide_s9 = product1_high_s9 + sample_b_wide_s9;
  wire y_over_s9 = y_wide_s9 > Y_MAX;
  wire y_under_s9 = y_wide_s9 < Y_MIN;

  always @(posedge clk) begin
    if (strobe_pipe[9]) begin
      if (y_over_s9) begin
        interp_s10 <= DATA_MAX;
      end else if (y_under_s9) begin
        interp_s10 <= DATA_MIN;
      end else begin
        interp_s10 <= y_wide_s9[PZL_DATA_W-1:0];
      end
    end
  end

endmodule
