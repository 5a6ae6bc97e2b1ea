module pzl_ctx_ring (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ring_request,
    input  wire [10:0] ring_gamma,
    output wire        ring_done,
    output wire [47:0] ring_apsk
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam ROOT_W     = PZL_CTX_RING_ROOT_W;
  localparam ROOT3_W    = PZL_CTX_RING_ROOT3_W;
  localparam REM_W      = PZL_CTX_RING_SQRT_REM_W;
  localparam QUOT_W     = PZL_CTX_RING_QUOT_W;
  localparam CONST_W    = PZL_CTX_RING_CONST_W;
  localparam NORM_W     = PZL_CTX_RING_NORM_W;
  localparam SHIFT_W    = PZL_CTX_RING_SHIFT_W;
  localparam TERM_W     = PZL_CTX_RING_TERM_W;
  localparam SUM_W      = PZL_CTX_RING_SUM_W;
  localparam DEN_W      = PZL_CTX_RING_DEN_W;
  localparam NUM_W      = PZL_CTX_RING_NUM_W;
  localparam ENERGY_W   = PZL_CTX_RING_ENERGY_W;
  localparam SQUARE_W   = PZL_CTX_RING_SQUARE_W;
  localparam PRODUCT_W  = PZL_CTX_RING_PRODUCT_W;
  localparam NIBBLE_W   = 4;
  localparam SQRT_DIFF_W = REM_W + NIBBLE_W + 1;
  localparam DIV_DIFF_W  = ROOT_W + 3;
  localparam INV_REM_W   = DEN_W - 1;
  localparam INV_DIFF_W  = INV_REM_W + 3;
  localparam GAMMA_W     = PZL_RING_W;

  localparam [ENERGY_W-1:0] ENERGY_ONE = 1 << 16;
  localparam [ROOT_W-1:0] INNER_REM_START = 1 << 16;
  localparam [QUOT_W-1:0] INV_SATURATE_AT = (1 << (QUOT_W - 1)) - 1;
  localparam [CONST_W-1:0] INV_SATURATED = {CONST_W{1'b1}};

  // step counter
  reg [PZL_CTX_RING_STEP_W-1:0] step_q;

  assign ring_done = step_q == PZL_CTX_RING_STALL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= {PZL_CTX_RING_STEP_W{1'b0}};
    end else if (!ring_request || ring_done) begin
      step_q <= {PZL_CTX_RING_STEP_W{1'b0}};
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  wire at_square;
  wire at_energy;
  wire at_normalize;
  wire at_product;
  wire at_terms;
  wire at_denominator;
  wire at_check;
  wire at_inv_divide;
  wire at_inv_round;
  wire at_sqrt;
  wire at_divide;
  wire at_radii_round;

  // only step 0 waits on the apb decode, because a started write stays in its access phase
  assign at_square      = ring_request && (step_q == PZL_CTX_RING_SQUARE);
  assign at_energy      = step_q == PZL_CTX_RING_ENERGY;
  assign at_normalize   = step_q == PZL_CTX_RING_NORMALIZE;
  assign at_product     = step_q == PZL_CTX_RING_PRODUCT;
  assign at_terms       = step_q == PZL_CTX_RING_TERMS;
  assign at_denominator = step_q == PZL_CTX_RING_DENOMINATOR;
  assign at_check       = step_q == PZL_CTX_RING_CHECK;
  assign at_inv_divide  = (step_q >= PZL_CTX_RING_INV_FIRST) && (step_q <= PZL_CTX_RING_INV_LAST);
  assign at_inv_round   = step_q == PZL_CTX_RING_INV_ROUND;
  assign at_sqrt        = (step_q >= PZL_CTX_RING_SQRT_FIRST) && (step_q <= PZL_CTX_RING_SQRT_LAST);
  assign at_divide      = (step_q >= PZL_CTX_RING_DIV_FIRST) && (step_q <= PZL_CTX_RING_DIV_LAST);
  assign at_radii_round = step_q == PZL_CTX_RING_RADII_ROUND;

  // gamma squared and 2^16 (1 + 3 gamma^2)
  reg [GAMMA_W-1:0]  gamma_q;
  reg [SQUARE_W-1:0] square_q;
  reg [ENERGY_W-1:0] radicand_q;

  always @(posedge clk) begin
    if (at_square) begin
      gamma_q  <= ring_gamma;
      square_q <= ring_gamma * ring_gamma;
    end
  end

  // the square root shifts the radicand out four bits per step, after the
  // normalization has read it in its first step
  wire [NIBBLE_W-1:0] nibble = radicand_q[ENERGY_W-1 -: NIBBLE_W];

  always @(posedge clk) begin
    if (at_energy) begin
      radicand_q <= ENERGY_ONE + {2'b00, square_q} + {1'b0, square_q, 1'b0};
    end else if (at_sqrt) begin
      radicand_q <= {radicand_q[ENERGY_W-NIBBLE_W-1:0], {NIBBLE_W{1'b0}}};
    end
  end

  // radix-4 square root of 2^36 (1 + 3 gamma^2)
  reg [ROOT_W-1:0]  root_q;
  reg [ROOT3_W-1:0] root3_q;
  reg [ROOT3_W-1:0] root3p1_q;
  reg [REM_W-1:0]   sqrt_rem_q;

  wire [SQRT_DIFF_W-1:0] sqrt_shifted = {1'b0, sqrt_rem_q, nibble};
  wire [SQRT_DIFF_W-1:0] sqrt_diff1 = sqrt_shifted - {{(SQRT_DIFF_W-ROOT_W-3){1'b0}}, root_q, 3'b001};
  wire [SQRT_DIFF_W-1:0] sqrt_diff2 = sqrt_shifted - {{(SQRT_DIFF_W-ROOT_W-4){1'b0}}, root_q, 4'b0100};
  wire [SQRT_DIFF_W-1:0] sqrt_diff3 = sqrt_shifted - {{(SQRT_DIFF_W-ROOT3_W-3){1'b0}}, root3p1_q, 3'b001};
  wire [ROOT3_W-3:0]     root3p2 = root3p1_q[ROOT3_W-3:0] + 1'b1;

  always @(posedge clk) begin
    if (at_energy) begin
      root_q     <= {ROOT_W{1'b0}};
      root3_q    <= {ROOT3_W{1'b0}};
      root3p1_q  <= {{(ROOT3_W-1){1'b0}}, 1'b1};
      sqrt_rem_q <= {REM_W{1'b0}};
    end else if (at_sqrt) begin
      if (!sqrt_diff3[SQRT_DIFF_W-1]) begin
        root_q     <= {root_q[ROOT_W-3:0], 2'd3};
        root3_q    <= {root3p2, 2'b01};
        root3p1_q  <= {root3p2, 2'b10};
        sqrt_rem_q <= sqrt_diff3[REM_W-1:0];
      end else if (!sqrt_diff2[SQRT_DIFF_W-1]) begin
        root_q     <= {root_q[ROOT_W-3:0], 2'd2};
        root3_q    <= {root3p1_q[ROOT3_W-3:0], 2'b10};
        root3p1_q  <= {root3p1_q[ROOT3_W-3:0], 2'b11};
        sqrt_rem_q <= sqrt_diff2[REM_W-1:0];
      end else if (!sqrt_diff1[SQRT_DIFF_W-1]) begin
        root_q     <= {root_q[ROOT_W-3:0], 2'd1};
        root3_q    <= {root3_q[ROOT3_W-3:0], 2'b11};
        root3p1_q  <= {root3p1_q[ROOT3_W-3:0], 2'b00};
        sqrt_rem_q <= sqrt_diff1[REM_W-1:0];
      end else begin
        root_q     <= {root_q[ROOT_W-3:0], 2'd0};
        root3_q    <= {root3_q[ROOT3_W-3:0], 2'b00};
        root3p1_q  <= {root3_q[ROOT3_W-3:0], 2'b01};
        sqrt_rem_q <= sqrt_shifted[REM_W-1:0];
      end
    end
  end

  // radix-4 divisions of 2^34 and 2^26 gamma by the root
  reg [CONST_W-1:0] inner_q;
  reg [CONST_W-1:0] outer_q;

  genvar radius;
  generate
    for (radius = 0; radius < 2; radius = radius + 1) begin : g_radius
      reg  [ROOT_W-1:0]     rem_q;
      // the radius quotients stay below 2^17
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [QUOT_W-1:0]     quot_q;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [DIV_DIFF_W-1:0] shifted = {1'b0, rem_q, 2'b00};
      wire [DIV_DIFF_W-1:0] diff1 = shifted - {3'b000, root_q};
      wire [DIV_DIFF_W-1:0] diff2 = shifted - {2'b00, root_q, 1'b0};
      wire [DIV_DIFF_W-1:0] diff3 = shifted - {1'b0, root3_q};
      wire [CONST_W-1:0]    rounded = quot_q[QUOT_W-2:1] + {{(CONST_W-1){1'b0}}, quot_q[0]};

      always @(posedge clk) begin
        if (at_energy) begin
          rem_q <= (radius == 0) ? INNER_REM_START : {{(ROOT_W-GAMMA_W-8){1'b0}}, gamma_q, 8'd0};
        end else if (at_divide) begin
          if (!diff3[DIV_DIFF_W-1]) begin
            rem_q  <= diff3[ROOT_W-1:0];
            quot_q <= {quot_q[QUOT_W-3:0], 2'd3};
          end else if (!diff2[DIV_DIFF_W-1]) begin
            rem_q  <= diff2[ROOT_W-1:0];
            quot_q <= {quot_q[QUOT_W-3:0], 2'd2};
          end else if (!diff1[DIV_DIFF_W-1]) begin
            rem_q  <= diff1[ROOT_W-1:0];
            quot_q <= {quot_q[QUOT_W-3:0], 2'd1};
          end else begin
            rem_q  <= shifted[ROOT_W-1:0];
            quot_q <= {quot_q[QUOT_W-3:0], 2'd0};
          end
        end
      end

      if (radius == 0) begin : g_inner
        always @(posedge clk) begin
          if (at_radii_round) begin
            inner_q <= rounded;
          end
        end
      end else begin : g_outer
        always @(posedge clk) begin
          if (at_radii_round) begin
            outer_q <= rounded;
          end
        end
      end
    end
  endgenerate

  // energy normalized to 18 bits for the k_a path
  reg [NORM_W-1:0]  norm_q;
  reg [SHIFT_W-1:0] shift_q;
  reg [SHIFT_W-1:0] shift;

  always @(*) begin
    casez (radicand_q[ENERGY_W-1:NORM_W])
      6'b1?????: shift = 3'd6;
      6'b01????: shift = 3'd5;
      6'b001???: shift = 3'd4;
      6'b0001??: shift = 3'd3;
      6'b00001?: shift = 3'd2;
      6'b000001: shift = 3'd1;
      default:   shift = 3'd0;
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENERGY_W-1:0] normalized = radicand_q >> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (at_normalize) begin
      norm_q  <= normalized[NORM_W-1:0];
      shift_q <= shift;
    end
  end

  // terms of D^2 + 4 D - 8, scaled by 2^-8
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] product_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TERM_W-1:0]    linear_q;
  reg [TERM_W-1:0]    offset_q;
  reg [SUM_W-1:0]     sum_q;
  reg [NUM_W-1:0]     num_q;
  reg [DEN_W-1:0]     den_q;

  wire [TERM_W-1:0] product_term = product_q[PRODUCT_W-1:PZL_CTX_RING_PRODUCT_DROP];
  wire [SHIFT_W:0]  linear_shift = PZL_CTX_RING_LINEAR_SHIFT[SHIFT_W:0] - {1'b0, shift_q};
  wire [SHIFT_W+1:0] offset_shift = PZL_CTX_RING_OFFSET_EXP[SHIFT_W+1:0] - {shift_q, 1'b0};

  always @(posedge clk) begin
    if (at_product) begin
      product_q <= norm_q * norm_q;
      linear_q  <= {{(TERM_W-NORM_W){1'b0}}, norm_q} << linear_shift;
      offset_q  <= {{(TERM_W-1){1'b0}}, 1'b1} << offset_shift;
    end
    if (at_terms) begin
      sum_q <= {1'b0, product_term} + {1'b0, linear_q};
      num_q <= {2'b00, product_term} + {1'b0, product_term, 1'b0};
    end
    if (at_denominator) begin
      den_q <= {1'b0, sum_q} - {2'b00, offset_q};
    end
  end

  // 3 D^2 / (2 (D^2 + 4 D - 8)) by radix-4 division, saturated above 4
  reg [INV_DIFF_W-2:0]             den3_q;
  reg                              saturate_q;
  reg [INV_REM_W-1:0]              inv_rem_q;
  reg [PZL_CTX_RING_NUM_DROP-1:0]  inv_low_q;
  reg [QUOT_W-1:0]                 inv_quot_q;
  reg [CONST_W-1:0]                inv_q;

  wire [INV_REM_W-1:0]  den_magnitude = den_q[INV_REM_W-1:0];
  wire [INV_REM_W:0]    first_diff = {4'b0000, num_q[NUM_W-1:PZL_CTX_RING_NUM_DROP]}
                                     - {1'b0, den_magnitude};
  wire [INV_DIFF_W-1:0] inv_shifted = {1'b0, inv_rem_q, inv_low_q[PZL_CTX_RING_NUM_DROP-1 -: 2]};
  wire [INV_DIFF_W-1:0] inv_diff1 = inv_shifted - {3'b000, den_magnitude};
  wire [INV_DIFF_W-1:0] inv_diff2 = inv_shifted - {2'b00, den_magnitude, 1'b0};
  wire [INV_DIFF_W-1:0] inv_diff3 = inv_shifted - {1'b0, den3_q};
  wire [CONST_W-1:0]    inv_rounded = inv_quot_q[QUOT_W-2:1]
                                      + {{(CONST_W-1){1'b0}}, inv_quot_q[0]};

  always @(posedge clk) begin
    if (at_check) begin
      den3_q     <= {2'b00, den_magnitude} + {1'b0, den_magnitude, 1'b0};
      saturate_q <= den_q[DEN_W-1] || !first_diff[INV_REM_W];
      inv_rem_q  <= {{(INV_REM_W-NUM_W+PZL_CTX_RING_NUM_DROP){1'b0}},
                     num_q[NUM_W-1:PZL_CTX_RING_NUM_DROP]};
      inv_low_q  <= num_q[PZL_CTX_RING_NUM_DROP-1:0];
    end else if (at_inv_divide) begin
      inv_low_q <= {inv_low_q[PZL_CTX_RING_NUM_DROP-3:0], 2'b00};
      if (!inv_diff3[INV_DIFF_W-1]) begin
        inv_rem_q  <= inv_diff3[INV_REM_W-1:0];
        inv_quot_q <= {inv_quot_q[QUOT_W-3:0], 2'd3};
      end else if (!inv_diff2[INV_DIFF_W-1]) begin
        inv_rem_q  <= inv_diff2[INV_REM_W-1:0];
        inv_quot_q <= {inv_quot_q[QUOT_W-3:0], 2'd2};
      end else if (!inv_diff1[INV_DIFF_W-1]) begin
        inv_rem_q  <= inv_diff1[INV_REM_W-1:0];
        inv_quot_q <= {inv_quot_q[QUOT_W-3:0], 2'd1};
      end else begin
        inv_rem_q  <= inv_shifted[INV_REM_W-1:0];
        inv_quot_q <= {inv_quot_q[QUOT_W-3:0], 2'd0};
      end
    end
    if (at_inv_round) begin
      if (saturate_q || (inv_quot_q >= INV_SATURATE_AT)) begin
        inv_q <= INV_SATURATED;
      end else begin
        inv_q <= inv_rounded;
      end
    end
  end

  assign ring_apsk = {inv_q, outer_q, inner_q};

endmodule
