module pzl_mf_checker #(
    parameter NUM_CARRIERS = 32,
    parameter SLOT_W = $clog2(NUM_CARRIERS)
) (
    input logic clk,
    input logic rst_n,
    input logic ing_valid,
    input logic [SLOT_W-1:0] ing_slot,
    input logic ing_first,
    input logic ing_apply,
    input logic [7:0] ing_scnt,
    input logic [NUM_CARRIERS-1:0] ctx_direct_apply,
    input logic ctx_coef_wr_valid,
    input logic [4:0] ctx_coef_wr_index,
    input logic mf_valid,
    input logic [SLOT_W-1:0] mf_slot,
    input logic mf_first,
    input logic [7:0] mf_scnt,
    input logic mf_applied_valid,
    input logic [SLOT_W-1:0] mf_applied_slot,
    input logic history_rd_en,
    input logic [SLOT_W-1:0] history_rd_addr,
    input logic history_wr_en,
    input logic [SLOT_W-1:0] history_wr_addr
);

  localparam LATENCY = 12;
  localparam NUM_COEF = 21;
  localparam GAP_W = 16;

  // cycles since each carrier's last history read
  logic [GAP_W-1:0] since_read[NUM_CARRIERS];
  logic [7:0] in_flight[NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] write_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        since_read[c] <= '1;
        in_flight[c] <= '0;
      end
      write_owed <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (history_rd_en && history_rd_addr == SLOT_W'(c)) begin
          write_owed[c] <= 1'b1;
        end else if (history_wr_en && history_wr_addr == SLOT_W'(c)) begin
          write_owed[c] <= 1'b0;
        end
        if (history_rd_en && history_rd_addr == SLOT_W'(c)) begin
          since_read[c] <= 1;
        end else if (since_read[c] != '1) begin
          since_read[c] <= since_read[c] + 1'b1;
        end
        in_flight[c] <= in_flight[c] + 8'(ing_valid && ing_slot == SLOT_W'(c)) -
            8'(mf_valid && mf_slot == SLOT_W'(c));
      end
    end
  end

  // tags and latency
  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |-> ##LATENCY (mf_valid && mf_slot == $past(ing_slot, LATENCY) &&
                              mf_first == $past(ing_first, LATENCY) &&
                              mf_scnt == $past(ing_scnt, LATENCY)));

  a_no_spurious_output : assert property (@(posedge clk) disable iff (!rst_n)
      mf_valid |-> $past(ing_valid, LATENCY));

  a_first_count : assert property (@(posedge clk) disable iff (!rst_n)
      mf_valid && mf_first |-> mf_scnt == 0);

  // history read-modify-write
  a_token_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      history_rd_en |-> since_read[history_rd_addr] >= NUM_CARRIERS);

  // the word of the carrier's previous token is written back before the next read
  a_history_rmw_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      history_rd_en |-> !write_owed[history_rd_addr]);

  a_history_write_read : assert property (@(posedge clk) disable iff (!rst_n)
      history_wr_en |-> write_owed[history_wr_addr]);

  a_ram_collision : assert property (@(posedge clk) disable iff (!rst_n)
      !(history_rd_en && history_wr_en && history_rd_addr == history_wr_addr));

  // configuration
  a_apply_report : assert property (@(posedge clk) disable iff (!rst_n)
      mf_applied_valid |-> $past(ing_valid && ing_apply) && mf_applied_slot == $past(ing_slot));

  a_apply_reported : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid && ing_apply |=> mf_applied_valid);

  a_direct_apply_idle : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_direct_apply == '0 || (ing_valid && ctx_direct_apply[ing_slot]) == 1'b0);

  generate
    for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
      a_direct_apply_drained : assert property (@(posedge clk) disable iff (!rst_n)
          ctx_direct_apply[carrier] |-> in_flight[carrier] == 0);
    end
  endgenerate

  a_coef_index : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_coef_wr_valid |-> ctx_coef_wr_index < NUM_COEF);

endmodule

module pzl_mf_rail_gate_checker #(
    parameter STAGES = 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire [STAGES-1:0] token,
    input wire [STAGES-1:0] gate_enable
);

  // the unit test builds without the shared checkers, so the rail keeps its own copy
  pzl_mf_stage_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) (token & ~gate_enable) == {STAGES{1'b0}})
  else $error("pzl_mf_rail: token %b entered stages with closed gates %b", token, gate_enable);

endmodule

bind pzl_mf pzl_mf_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_mf_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_valid        (ing_valid),
    .ing_slot         (ing_slot),
    .ing_first        (ing_first),
    .ing_apply        (ing_apply),
    .ing_scnt         (ing_scnt),
    .ctx_direct_apply (ctx_direct_apply),
    .ctx_coef_wr_valid(ctx_coef_wr_valid),
    .ctx_coef_wr_index(ctx_coef_wr_index),
    .mf_valid         (mf_valid),
    .mf_slot          (mf_slot),
    .mf_first         (mf_first),
    .mf_scnt          (mf_scnt),
    .mf_applied_valid (mf_applied_valid),
    .mf_applied_slot  (mf_applied_slot),
    .history_rd_en    (u_history.rd_en),
    .history_rd_addr  (u_history.rd_addr),
    .history_wr_en    (u_history.wr_en),
    .history_wr_addr  (u_history.wr_addr)
);

bind pzl_mf_rail pzl_mf_rail_gate_checker #(
    .STAGES(LAST_STAGE + 1)
) u_pzl_mf_rail_gates (
    .clk        (clk),
    .rst_n      (rst_n),
    .token      ({mf_valid_q, mf_valid_s0}),
    .gate_enable(mf_stage_load)
);
