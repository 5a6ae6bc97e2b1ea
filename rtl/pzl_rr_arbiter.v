module pzl_rr_arbiter #(
    parameter WIDTH = 32
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [WIDTH-1:0]                    request,
    input  wire                                advance,
    output wire [WIDTH-1:0]                    grant,
    output reg  [(WIDTH > 1 ? $clog2(WIDTH) : 1)-1:0] grant_index
);

  localparam INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam [WIDTH-1:0] ONE = 1;

  reg  [WIDTH-1:0] priority_mask;
  wire [WIDTH-1:0] request_masked;
  wire [WIDTH-1:0] grant_masked;
  wire [WIDTH-1:0] grant_unmasked;
  wire             use_masked;
  wire             any_request;
  integer          bit_index;

  // lowest requester at or above the pointer, else lowest overall
  assign request_masked = request & priority_mask;
  assign grant_masked   = request_masked & (~request_masked + ONE);
  assign grant_unmasked = request & (~request + ONE);
  assign use_masked     = |request_masked;
  assign any_request    = |request;
  assign grant          = use_masked ? grant_masked : grant_unmasked;

  always @(*) begin
    grant_index = {INDEX_W{1'b0}};
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (grant[bit_index]) begin
        grant_index = grant_index | bit_index[INDEX_W-1:0];
      end
    end
  end

  // pointer moves to the bit above the last grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= {WIDTH{1'b1}};
    end else if (advance && any_request) begin
      priority_mask <= ~(grant | (grant - ONE));
    end
  end

endmodule
