module pzl_cfg_load #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [        NUM_CARRIERS-1:0] ctx_direct_apply,
    input  wire                            pre_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] pre_slot,
    input  wire                            token_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] token_slot,
    input  wire                            token_apply,
    output wire                            token_load,
    output wire                            load_valid,
    output wire [$clog2(NUM_CARRIERS)-1:0] load_slot,
    output wire [        NUM_CARRIERS-1:0] owed
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);

  reg  [NUM_CARRIERS-1:0] owed_q;
  reg  [      SLOT_W-1:0] position_q;
  wire                    drain;
  wire [NUM_CARRIERS-1:0] loaded;

  // a token loads when it is marked or its carrier still owes a direct apply
  assign token_load = token_valid && (token_apply || owed_q[token_slot]);

  // an empty cycle writes the owed row of the slot that would be here, unless
  // that carrier's token reads the array in this cycle and loads itself next
  assign drain = !token_valid && owed_q[position_q]
                 && !(pre_valid && (pre_slot == position_q));

  assign load_valid = token_load || drain;
  assign load_slot = token_valid ? token_slot : position_q;
  assign loaded = load_valid ? ({{(NUM_CARRIERS - 1) {1'b0}}, 1'b1} << load_slot)
                             : {NUM_CARRIERS{1'b0}};
  assign owed = owed_q;

  // slot position follows the tokens and counts on through empty cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q     <= {NUM_CARRIERS{1'b0}};
      position_q <= {SLOT_W{1'b0}};
    end else begin
      owed_q     <= (owed_q & ~loaded) | ctx_direct_apply;
      position_q <= (token_valid ? token_slot : position_q) + 1'b1;
    end
  end

endmodule
