module pzl_formal_iso_load (
    input wire [2:0] carrier_a_in,
    input wire [2:0] carrier_b_in,
    input wire       a_valid,
    input wire       b_valid,
    input wire       a_direct,
    input wire [7:0] other_direct
);

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam LOAD_LAG = 2 * NUM_CARRIERS;
  localparam [5:0] SINCE_MAX = 6'd63;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // carriers chosen once
  reg               started = 1'b0;
  reg  [SLOT_W-1:0] carrier_a_q;
  reg  [SLOT_W-1:0] carrier_b_q;
  wire [SLOT_W-1:0] carrier_a = started ? carrier_a_q : carrier_a_in;
  wire [SLOT_W-1:0] carrier_b = started ? carrier_b_q : carrier_b_in;

  always @(posedge clk) begin
    started     <= 1'b1;
    carrier_a_q <= carrier_a;
    carrier_b_q <= carrier_b;
  end

  always @* assume (carrier_a != carrier_b);

  // tokens of a and b, announced one cycle ahead
  reg                     a_pre_valid = 1'b0;
  reg                     b_pre_valid = 1'b0;
  reg                     token_valid = 1'b0;
  reg  [      SLOT_W-1:0] token_slot;
  reg  [NUM_CARRIERS-1:0] direct_apply = '0;
  wire                    pre_valid = a_pre_valid || b_pre_valid;
  wire [      SLOT_W-1:0] pre_slot = a_pre_valid ? carrier_a : carrier_b;
  wire [NUM_CARRIERS-1:0] a_mask = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1} << carrier_a;

  always @(posedge clk) begin
    a_pre_valid  <= a_valid && rst_n;
    b_pre_valid  <= b_valid && rst_n;
    token_valid  <= pre_valid;
    token_slot   <= pre_slot;
    direct_apply <= rst_n ? (other_direct & ~a_mask) | (a_direct ? a_mask : '0) : '0;
  end

  always @* assume (!(a_pre_valid && b_pre_valid));

  // symbols of one carrier are at least 2N cycles apart
  reg [5:0] a_since = SINCE_MAX;
  reg [5:0] b_since = SINCE_MAX;
  wire      a_token = token_valid && token_slot == carrier_a;
  wire      b_token = token_valid && token_slot == carrier_b;

  always @(posedge clk) begin
    if (a_token) a_since <= 6'd1;
    else if (a_since != SINCE_MAX) a_since <= a_since + 1'b1;
    if (b_token) b_since <= 6'd1;
    else if (b_since != SINCE_MAX) b_since <= b_since + 1'b1;
  end

  always @* begin
    if (checking && a_pre_valid) assume (a_since >= 6'(SPACING - 1) && !a_token);
    if (checking && b_pre_valid) assume (b_since >= 6'(SPACING - 1) && !b_token);
  end

  // pzl_ctx issues no direct apply to a carrier while its rows load
  reg [5:0] lock = 6'd0;
  wire      a_direct_apply = (direct_apply & a_mask) != '0;

  always @(posedge clk) begin
    if (a_direct_apply) lock <= 6'(LOAD_LAG);
    else if (lock != 6'd0) lock <= lock - 1'b1;
  end

  always @* begin
    if (lock != 6'd0) assume (!a_direct_apply);
  end

  wire [NUM_CARRIERS-1:0] owed;

  pzl_cfg_load #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_direct_apply(direct_apply),
      .pre_valid       (pre_valid),
      .pre_slot        (pre_slot),
      .token_valid     (token_valid),
      .token_slot      (token_slot),
      .token_apply     (1'b0),
      .token_load      (),
      .load_valid      (),
      .load_slot       (),
      .owed            (owed)
  );

  // the owed row of a is loaded within the load lag
  always @* begin
    if (checking) pzl_formal_iso_load_lag: assert ((owed & a_mask) == '0 || lock != 6'd0);
  end

endmodule
