module pzl_ram_1r1w_checker #(
    parameter WIDTH = 16,
    parameter DEPTH = 32
) (
    input wire                     clk,
    input wire                     rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr
);

  // a same-address read would see the tile's old or new word depending on the macro
  pzl_ram_no_read_during_write :
  assert property (@(posedge clk) !(rd_en && wr_en && (rd_addr == wr_addr)))
  else $error("pzl_ram_1r1w %0dx%0d: read and write of address %0d in one cycle", WIDTH, DEPTH, rd_addr);

  pzl_ram_read_in_range :
  assert property (@(posedge clk) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("pzl_ram_1r1w %0dx%0d: read address %0d out of range", WIDTH, DEPTH, rd_addr);

  pzl_ram_write_in_range :
  assert property (@(posedge clk) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("pzl_ram_1r1w %0dx%0d: write address %0d out of range", WIDTH, DEPTH, wr_addr);

endmodule

module pzl_rr_arbiter_checker #(
    parameter WIDTH = 32
) (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire [                              WIDTH-1:0] request,
    input wire                                         advance,
    input wire [                              WIDTH-1:0] grant,
    input wire [(WIDTH > 1 ? $clog2(WIDTH) : 1)-1:0] grant_index
);

  localparam INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  localparam [INDEX_W-1:0] LAST_INDEX_RESET = INDEX_W'(WIDTH - 1);

  reg [INDEX_W-1:0] last_index;
  reg               skipped_request;
  integer           requester;
  integer           distance_requester;
  integer           distance_grant;

  // reference pointer, reset as if the top requester had just been served
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index <= LAST_INDEX_RESET;
    end else if (advance && (|request)) begin
      last_index <= grant_index;
    end
  end

  // a requester between the last grant and this one was passed over
  always @(*) begin
    skipped_request = 1'b0;
    distance_grant  = (int'(grant_index) + WIDTH - int'(last_index) - 1) % WIDTH;
    for (requester = 0; requester < WIDTH; requester = requester + 1) begin
      distance_requester = (requester + WIDTH - int'(last_index) - 1) % WIDTH;
      if (request[requester] && (distance_requester < distance_grant)) begin
        skipped_request = 1'b1;
      end
    end
  end

  pzl_arb_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  pzl_arb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == {WIDTH{1'b0}});

  pzl_arb_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (|request) |-> (|grant));

  pzl_arb_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (|grant) |-> grant[grant_index]);

  pzl_arb_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) (|grant) |-> !skipped_request);

endmodule

module pzl_reset_sync_checker (
    input wire clk,
    input wire rst_n_in,
    input wire rst_n_out
);

  pzl_reset_out_follows_in :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  // release needs two edges with the input high
  pzl_reset_release_two_edges :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in) && $past(rst_n_in, 2));

endmodule

module pzl_gated_stage_checker #(
    parameter STAGES = 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire [STAGES-1:0] token,
    input wire [STAGES-1:0] gate_enable
);

  // a token entering a stage whose clock gate is closed would be lost
  pzl_gated_stage_open :
  assert property (@(posedge clk) disable iff (!rst_n) (token & ~gate_enable) == {STAGES{1'b0}})
  else $error("pzl_gated_stage: token %b entered stages with closed gates %b", token, gate_enable);

endmodule

module pzl_pre_token_checker #(
    parameter SLOT_W = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire              pre_valid,
    input wire [SLOT_W-1:0] pre_slot,
    input wire              valid,
    input wire [SLOT_W-1:0] slot
);

  // the early copy announces exactly the next cycle's token
  pzl_pre_token_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid |=> valid)
  else $error("pzl_pre_token: announced token did not arrive");

  pzl_pre_token_none :
  assert property (@(posedge clk) disable iff (!rst_n) !pre_valid |=> !valid)
  else $error("pzl_pre_token: token arrived unannounced");

  pzl_pre_token_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid |=> slot == $past(pre_slot))
  else $error("pzl_pre_token: slot %0d differs from the announced one", slot);

endmodule

bind pzl_ram_1r1w pzl_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pzl_ram_1r1w_checker (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind pzl_rr_arbiter pzl_rr_arbiter_checker #(
    .WIDTH(WIDTH)
) u_pzl_rr_arbiter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

bind pzl_reset_sync pzl_reset_sync_checker u_pzl_reset_sync_checker (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
