module pzl_demap_metric (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        valid_d36,
    input  wire [ 1:0] mod_d36,
    input  wire [15:0] z_i_d36,
    input  wire [15:0] z_q_d36,
    input  wire [31:0] radii_d36,
    input  wire [15:0] amplitude_d40,
    input  wire [ 3:0] pairs_d40,
    output wire [71:0] coef_d47,
    output wire [ 3:0] hard_d47
);

  wire        valid_d39;
  wire [ 1:0] mod_d39;
  wire        sign_i_d39;
  wire        sign_q_d39;
  wire [31:0] radii_d39;
  wire [17:0] inner_square_d39;
  wire [17:0] outer_square_d39;
  wire [53:0] projection_a_d39;
  wire [53:0] projection_b_d39;
  wire [53:0] projection_c_d39;
  wire [99:0] psk_d39;

  // d36 to d39: folded symbol and projections
  pzl_demap_project u_project (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_d36       (valid_d36),
      .mod_d36         (mod_d36),
      .z_i_d36         (z_i_d36),
      .z_q_d36         (z_q_d36),
      .radii_d36       (radii_d36),
      .mod_d39         (mod_d39),
      .sign_i_d39      (sign_i_d39),
      .sign_q_d39      (sign_q_d39),
      .radii_d39       (radii_d39),
      .inner_square_d39(inner_square_d39),
      .outer_square_d39(outer_square_d39),
      .projection_a_d39(projection_a_d39),
      .projection_b_d39(projection_b_d39),
      .projection_c_d39(projection_c_d39),
      .psk_d39         (psk_d39),
      .valid_d39       (valid_d39)
  );

  // d39 to d46: ring products, point metrics and maxima
  pzl_demap_maxlog u_maxlog (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_d39       (valid_d39),
      .mod_d39         (mod_d39),
      .sign_i_d39      (sign_i_d39),
      .sign_q_d39      (sign_q_d39),
      .radii_d39       (radii_d39),
      .inner_square_d39(inner_square_d39),
      .outer_square_d39(outer_square_d39),
      .projection_a_d39(projection_a_d39),
      .projection_b_d39(projection_b_d39),
      .projection_c_d39(projection_c_d39),
      .psk_d39         (psk_d39),
      .amplitude_d40   (amplitude_d40),
      .pairs_d40       (pairs_d40),
      .coef_d47        (coef_d47),
      .hard_d47        (hard_d47)
  );

endmodule
