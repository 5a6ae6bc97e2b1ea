module pzl_ted_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic itp_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] itp_slot,
    input logic itp_first,
    input logic itp_ontime,
    input logic [7:0] itp_scnt,
    input logic ted_corr_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] ted_corr_slot,
    input logic [7:0] ted_corr_target,
    input logic ted_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] ted_slot,
    input logic [NUM_CARRIERS-1:0] ted_lock,
    input logic ted_tlock
);

  `include "pzl_defs.vh"
  `include "pzl_ted_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam CORR_STEPS = (PZL_TED_CORR_SPAN + NUM_CARRIERS - 1) / NUM_CARRIERS;

  // strobe order seen at the input
  logic [NUM_CARRIERS-1:0] seen;
  logic [NUM_CARRIERS-1:0] last_ontime;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen        <= '0;
      last_ontime <= '0;
    end else if (itp_valid) begin
      seen[itp_slot]        <= 1'b1;
      last_ontime[itp_slot] <= itp_ontime;
    end
  end

  property strobe_alternates;
    @(posedge clk) disable iff (!rst_n)
      itp_valid && !itp_first && seen[itp_slot] |-> itp_ontime != last_ontime[itp_slot];
  endproperty
  assert property (strobe_alternates)
  else $error("pzl_ted: mid and on-time out of order on carrier %0d", itp_slot);

  // fixed latencies
  wire symbol_in = itp_valid && itp_ontime;

  property correction_latency;
    @(posedge clk) disable iff (!rst_n)
      symbol_in |-> ##PZL_TED_CORR_LAT ted_corr_valid
          && ted_corr_slot == $past(itp_slot, PZL_TED_CORR_LAT)
          && ted_corr_target == PZL_SCNT_W'($past(itp_scnt, PZL_TED_CORR_LAT) + CORR_STEPS);
  endproperty
  assert property (correction_latency)
  else $error("pzl_ted: correction not exactly %0d cycles after its on-time interpolant", PZL_TED_CORR_LAT);

  property correction_has_source;
    @(posedge clk) disable iff (!rst_n)
      ted_corr_valid |-> $past(symbol_in, PZL_TED_CORR_LAT);
  endproperty
  assert property (correction_has_source)
  else $error("pzl_ted: correction without an on-time interpolant");

  property symbol_latency;
    @(posedge clk) disable iff (!rst_n)
      symbol_in |-> ##PZL_TED_SYM_LAT ted_valid && ted_slot == $past(itp_slot, PZL_TED_SYM_LAT);
  endproperty
  assert property (symbol_latency)
  else $error("pzl_ted: symbol token not exactly %0d cycles after its on-time interpolant", PZL_TED_SYM_LAT);

  property symbol_has_source;
    @(posedge clk) disable iff (!rst_n)
      ted_valid |-> $past(symbol_in, PZL_TED_SYM_LAT);
  endproperty
  assert property (symbol_has_source)
  else $error("pzl_ted: symbol token without an on-time interpolant");

  property lock_readback;
    @(posedge clk) disable iff (!rst_n)
      ted_valid |-> ted_lock[ted_slot] == ted_tlock;
  endproperty
  assert property (lock_readback)
  else $error("pzl_ted: ted_lock of carrier %0d differs from the symbol token", ted_slot);

endmodule

module pzl_ted_spacing_checker #(
    parameter NUM_CARRIERS = 32,
    parameter STAGE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam SPACING_W = $clog2(SPACING) + 1;

  // cycles since the last on-time token of each carrier at this stage
  logic [NUM_CARRIERS-1:0] seen;
  logic [SPACING_W-1:0] since[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        since[carrier] <= '0;
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (valid && slot == SLOT_W'(carrier)) begin
          seen[carrier]  <= 1'b1;
          since[carrier] <= SPACING_W'(1);
        end else if (since[carrier] != SPACING_W'(SPACING)) begin
          since[carrier] <= since[carrier] + 1'b1;
        end
      end
    end
  end

  property symbol_spacing;
    @(posedge clk) disable iff (!rst_n)
      valid && seen[slot] |-> since[slot] >= SPACING_W'(SPACING);
  endproperty
  assert property (symbol_spacing)
  else $error("pzl_ted: on-time tokens of carrier %0d closer than %0d cycles at stage s%0d", slot, SPACING, STAGE);

endmodule

module pzl_ted_loop_checker #(
    parameter INTEG_W = 30
) (
    input logic clk,
    input logic rst_n,
    input logic valid_s30,
    input logic signed [INTEG_W-1:0] integ_next_s30,
    input logic signed [INTEG_W-1:0] limit_s30
);

  property integrator_in_pull_range;
    @(posedge clk) disable iff (!rst_n)
      valid_s30 |-> integ_next_s30 <= limit_s30 && integ_next_s30 >= -limit_s30;
  endproperty
  assert property (integrator_in_pull_range)
  else $error("pzl_ted: integrator %0d outside the pull range %0d", integ_next_s30, limit_s30);

endmodule

bind pzl_ted pzl_ted_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_ted_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .itp_valid      (itp_valid),
    .itp_slot       (itp_slot),
    .itp_first      (itp_first),
    .itp_ontime     (itp_ontime),
    .itp_scnt       (itp_scnt),
    .ted_corr_valid (ted_corr_valid),
    .ted_corr_slot  (ted_corr_slot),
    .ted_corr_target(ted_corr_target),
    .ted_valid      (ted_valid),
    .ted_slot       (ted_slot),
    .ted_lock       (ted_lock),
    .ted_tlock      (ted_tlock)
);

bind pzl_ted pzl_ted_spacing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .STAGE       (0)
) u_pzl_ted_spacing_entry (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(symbol_s0),
    .slot (slot_s0)
);

bind pzl_ted pzl_ted_spacing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .STAGE       (21)
) u_pzl_ted_spacing_prev (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid_s21),
    .slot (slot_s21)
);

bind pzl_ted_lock pzl_ted_spacing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .STAGE       (3)
) u_pzl_ted_spacing_lock (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid_s3),
    .slot (slot_s3)
);

bind pzl_ted_loop pzl_ted_spacing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .STAGE       (27)
) u_pzl_ted_spacing_integ (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid_s27),
    .slot (slot_s27)
);

bind pzl_ted_loop pzl_ted_loop_checker #(
    .INTEG_W(PZL_TED_INTEG_W)
) u_pzl_ted_loop_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_s30     (valid_s30),
    .integ_next_s30(integ_next_s30),
    .limit_s30     (limit_s30)
);
