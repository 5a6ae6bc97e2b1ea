module pzl_ingress_checker #(
    parameter NUM_CARRIERS = 32,
    parameter SLOT_W = $clog2(NUM_CARRIERS)
) (
    input logic clk,
    input logic rst_n,
    input logic ing_tready,
    input logic [32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input logic [NUM_CARRIERS-1:0] ctx_direct_apply,
    input logic ctx_resync,
    input logic ing_valid,
    input logic [SLOT_W-1:0] ing_slot,
    input logic ing_first,
    input logic ing_apply,
    input logic [7:0] ing_scnt,
    input logic [11:0] ing_i,
    input logic [11:0] ing_q,
    input logic ing_gap_valid,
    input logic [SLOT_W-1:0] ing_gap_slot,
    input logic ing_idle,
    input logic ing_applied_valid,
    input logic [SLOT_W-1:0] ing_applied_slot,
    input logic [NUM_CARRIERS-1:0] ing_active_enable,
    input logic ing_process_s0,
    input logic ing_carrier_on_s1,
    input logic [SLOT_W-1:0] ing_slot_s1,
    input logic ing_token_s1,
    input logic count_rd_en,
    input logic [SLOT_W-1:0] count_rd_addr,
    input logic count_wr_en,
    input logic [SLOT_W-1:0] count_wr_addr
);

  localparam LATENCY = 4;
  localparam GAP_DELAY = 2;
  localparam CFG_W = 32;
  localparam COUNT_W = 16;

  // enable as seen from the ports, delayed to the acceptance cycle of a token
  logic [NUM_CARRIERS-1:0] enable_model;
  logic [NUM_CARRIERS-1:0] enable_history[LATENCY];
  logic [COUNT_W-1:0] since_token[NUM_CARRIERS];
  logic [COUNT_W-1:0] since_read[NUM_CARRIERS];
  logic [NUM_CARRIERS+LATENCY-2:0] resync_history;
  logic [NUM_CARRIERS-1:0] count_write_owed;

  // a count read leaves its carrier owing a write until the token writes back, unless a marked
  // disable drops the token in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_write_owed <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (count_rd_en && count_rd_addr == SLOT_W'(c)) begin
          count_write_owed[c] <= 1'b1;
        end else if (count_wr_en && count_wr_addr == SLOT_W'(c)) begin
          count_write_owed[c] <= 1'b0;
        end else if (ing_carrier_on_s1 && !ing_token_s1 && ing_slot_s1 == SLOT_W'(c)) begin
          count_write_owed[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_model <= '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        enable_history[stage] <= '0;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        since_token[c] <= '1;
        since_read[c] <= '1;
      end
      resync_history <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ctx_direct_apply[c] || (ing_applied_valid && ing_applied_slot == SLOT_W'(c))) begin
          enable_model[c] <= ctx_shadow_cfg[c*CFG_W];
        end

        if (ing_valid && ing_slot == SLOT_W'(c)) begin
          since_token[c] <= 1;
        end else if (since_token[c] != '1) begin
          since_token[c] <= since_token[c] + 1'b1;
        end

        if (ing_carrier_on_s1 && ing_slot_s1 == SLOT_W'(c)) begin
          since_read[c] <= 1;
        end else if (since_read[c] != '1) begin
          since_read[c] <= since_read[c] + 1'b1;
        end
      end

      enable_history[0] <= enable_model;
      for (int stage = 1; stage < LATENCY; stage++) begin
        enable_history[stage] <= enable_history[stage-1];
      end

      resync_history <= {resync_history[NUM_CARRIERS+LATENCY-3:0], ctx_resync};
    end
  end

  // input handshake
  a_tready : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> ing_tready);

  // tokens
  a_enabled_only : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |-> enable_history[LATENCY-1][ing_slot]);

  a_token_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |-> since_token[ing_slot] >= NUM_CARRIERS);

  a_state_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      ing_carrier_on_s1 |-> since_read[ing_slot_s1] >= NUM_CARRIERS);

  a_first_count : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid && ing_first |-> ing_scnt == 0);

  a_gap_token : assert property (@(posedge clk) disable iff (!rst_n)
      ing_gap_valid |-> ##GAP_DELAY (ing_valid && ing_slot == $past(ing_gap_slot, GAP_DELAY) &&
                                     ing_i == 0 && ing_q == 0));

  a_apply_token : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid && ing_apply |-> $past(ing_applied_valid, GAP_DELAY) &&
                                 $past(ing_applied_slot, GAP_DELAY) == ing_slot);

  a_enable_readback : assert property (@(posedge clk) disable iff (!rst_n)
      ing_active_enable == enable_model);

  // slot counter
  a_resync_stop : assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |-> resync_history[NUM_CARRIERS+LATENCY-2:LATENCY-1] == '0);

  a_idle : assert property (@(posedge clk) disable iff (!rst_n)
      ing_process_s0 |-> !ing_idle);

  // count read-modify-write
  a_count_rmw_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      count_rd_en |-> !count_write_owed[count_rd_addr]);

  a_count_write_read : assert property (@(posedge clk) disable iff (!rst_n)
      count_wr_en |-> count_write_owed[count_wr_addr]);

endmodule

bind pzl_ingress pzl_ingress_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_tready       (ing_tready),
    .ctx_shadow_cfg   (ctx_shadow_cfg),
    .ctx_direct_apply (ctx_direct_apply),
    .ctx_resync       (ctx_resync),
    .ing_valid        (ing_valid),
    .ing_slot         (ing_slot),
    .ing_first        (ing_first),
    .ing_apply        (ing_apply),
    .ing_scnt         (ing_scnt),
    .ing_i            (ing_i),
    .ing_q            (ing_q),
    .ing_gap_valid    (ing_gap_valid),
    .ing_gap_slot     (ing_gap_slot),
    .ing_idle         (ing_idle),
    .ing_applied_valid(ing_applied_valid),
    .ing_applied_slot (ing_applied_slot),
    .ing_active_enable(ing_active_enable),
    .ing_process_s0   (ing_process_s0),
    .ing_carrier_on_s1(ing_carrier_on_s1),
    .ing_slot_s1      (ing_slot_s1),
    .ing_token_s1     (ing_token_s1),
    .count_rd_en      (u_count.rd_en),
    .count_rd_addr    (u_count.rd_addr),
    .count_wr_en      (u_count.wr_en),
    .count_wr_addr    (u_count.wr_addr)
);
