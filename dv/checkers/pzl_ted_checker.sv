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

module pzl_ted_norm_checker #(
    parameter DATA_W = 16,
    parameter NOM_LOG2 = 13
) (
    input logic clk,
    input logic rst_n,
    input logic cordic_load,
    input logic recip_load,
    input logic signed [DATA_W-1:0] cordic_i_s1,
    input logic signed [DATA_W-1:0] cordic_q_s1,
    input logic signed [DATA_W-1:0] recip_i_s1,
    input logic signed [DATA_W-1:0] recip_q_s1,
    input logic valid_s20,
    input logic cordic_valid_s20,
    input logic recip_valid_s20,
    input logic signed [DATA_W-1:0] cordic_i_s20,
    input logic signed [DATA_W-1:0] cordic_q_s20,
    input logic valid_s21,
    input logic [1:0] mode_s21
);

  `include "pzl_defs.vh"

  localparam signed [DATA_W-1:0] NOMINAL = 1 << NOM_LOG2;

  // operand isolation
  property cordic_inputs_held;
    @(posedge clk) disable iff (!rst_n)
      !cordic_load |=> $stable(cordic_i_s1) && $stable(cordic_q_s1);
  endproperty
  assert property (cordic_inputs_held)
  else $error("pzl_ted: mu = 0 normalizer input changed for a token of another mode");

  property recip_inputs_held;
    @(posedge clk) disable iff (!rst_n)
      !recip_load |=> $stable(recip_i_s1) && $stable(recip_q_s1);
  endproperty
  assert property (recip_inputs_held)
  else $error("pzl_ted: mu = -1 normalizer input changed for a token of another mode");

  // normalizer results line up with the token
  property result_with_token;
    @(posedge clk) disable iff (!rst_n)
      (cordic_valid_s20 || recip_valid_s20) |-> valid_s20 && !(cordic_valid_s20 && recip_valid_s20);
  endproperty
  assert property (result_with_token)
  else $error("pzl_ted: normalizer result without its token or from both normalizers");

  property result_of_mode;
    @(posedge clk) disable iff (!rst_n)
      valid_s21 |-> ((mode_s21 == PZL_MU_ZERO) == $past(cordic_valid_s20))
          && ((mode_s21 == PZL_MU_MINUS1) == $past(recip_valid_s20));
  endproperty
  assert property (result_of_mode)
  else $error("pzl_ted: normalizer result does not match the mode of its token");

  property cordic_bounded;
    @(posedge clk) disable iff (!rst_n)
      cordic_valid_s20 |-> cordic_i_s20 <= NOMINAL && cordic_i_s20 >= -NOMINAL
          && cordic_q_s20 <= NOMINAL && cordic_q_s20 >= -NOMINAL;
  endproperty
  assert property (cordic_bounded)
  else $error("pzl_ted: mu = 0 output (%0d, %0d) beyond A_NOM", cordic_i_s20, cordic_q_s20);

endmodule

module pzl_ted_rmw_checker #(
    parameter NUM_CARRIERS = 32,
    parameter string NAME = ""
) (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] rd_slot,
    input logic owner_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] owner_slot,
    input logic wr_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] wr_slot
);

  // a carrier's word is owed a write from the owner until the write lands
  logic [NUM_CARRIERS-1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (owner_valid && owner_slot == $clog2(NUM_CARRIERS)'(carrier)) begin
          owed[carrier] <= 1'b1;
        end else if (wr_valid && wr_slot == $clog2(NUM_CARRIERS)'(carrier)) begin
          owed[carrier] <= 1'b0;
        end
      end
    end
  end

  property write_before_next_read;
    @(posedge clk) disable iff (!rst_n)
      rd_valid |-> !owed[rd_slot];
  endproperty
  assert property (write_before_next_read)
  else $error("pzl_ted: %s of carrier %0d read again before its write-back", NAME, rd_slot);

endmodule

module pzl_ted_config_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic entry_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] entry_slot,
    input logic exit_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] exit_slot,
    input logic [NUM_CARRIERS-1:0] ctx_direct_apply,
    input logic config_rd_en,
    input logic [$clog2(NUM_CARRIERS)-1:0] config_rd_addr,
    input logic config_wr_en,
    input logic [$clog2(NUM_CARRIERS)-1:0] config_wr_addr
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam COUNT_W = 4;

  // on-time tokens of each carrier between entry and the correction
  logic [COUNT_W-1:0] in_flight[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        in_flight[carrier] <= '0;
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        logic enter;
        logic leave;
        enter = entry_valid && entry_slot == SLOT_W'(carrier);
        leave = exit_valid && exit_slot == SLOT_W'(carrier);
        in_flight[carrier] <= in_flight[carrier] + COUNT_W'(enter) - COUNT_W'(leave);
      end
    end
  end

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    property no_direct_apply_inside;
      @(posedge clk) disable iff (!rst_n)
        ctx_direct_apply[carrier] |-> in_flight[carrier] == '0;
    endproperty
    assert property (no_direct_apply_inside)
    else $error("pzl_ted: direct apply of carrier %0d with an on-time token inside", carrier);
  end

  // tile rule of the active configuration array
  property config_row_not_read_and_written;
    @(posedge clk) disable iff (!rst_n)
      config_rd_en && config_wr_en |-> config_rd_addr != config_wr_addr;
  endproperty
  assert property (config_row_not_read_and_written)
  else $error("pzl_ted: active configuration row %0d read and written in one cycle", config_wr_addr);

endmodule

module pzl_ted_owed_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] ctx_pending,
    input logic [NUM_CARRIERS-1:0] owed
);

  // the commit stays pending until every owed row is written
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    property owed_load_before_pending_falls;
      @(posedge clk) disable iff (!rst_n)
        $fell(ctx_pending[carrier]) |-> !owed[carrier];
    endproperty
    assert property (owed_load_before_pending_falls)
    else $error("pzl_ted: commit of carrier %0d cleared with its active configuration still owed", carrier);
  end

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

bind pzl_ted_entry pzl_ted_spacing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .STAGE       (0)
) u_pzl_ted_spacing_entry (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(symbol_s0),
    .slot (slot_s0)
);

bind pzl_ted_detect pzl_ted_spacing_checker #(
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

bind pzl_ted pzl_ted_norm_checker #(
    .DATA_W  (PZL_DATA_W),
    .NOM_LOG2(PZL_TED_NOM_LOG2)
) u_pzl_ted_norm_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cordic_load     (u_entry.symbol_s0 && u_entry.mode_zero_s0),
    .recip_load      (u_entry.symbol_s0 && u_entry.mode_minus1_s0),
    .cordic_i_s1     (cordic_i_s1),
    .cordic_q_s1     (cordic_q_s1),
    .recip_i_s1      (recip_i_s1),
    .recip_q_s1      (recip_q_s1),
    .valid_s20       (valid_s20),
    .cordic_valid_s20(cordic_valid_s20),
    .recip_valid_s20 (recip_valid_s20),
    .cordic_i_s20    (cordic_i_s20),
    .cordic_q_s20    (cordic_q_s20),
    .valid_s21       (valid_s21),
    .mode_s21        (mode_s21)
);

bind pzl_ted pzl_gated_stage_checker #(
    .STAGES(PZL_TED_NORM_STAGES)
) u_pzl_ted_norm_gates (
    .clk        (clk),
    .rst_n      (rst_n),
    .token      ({norm_valid[PZL_TED_NORM_STAGES-2:0], valid_s1}),
    .gate_enable(norm_load)
);

bind pzl_ted pzl_gated_stage_checker #(
    .STAGES(PZL_TED_NORM_LAT)
) u_pzl_ted_direct_gates (
    .clk        (clk),
    .rst_n      (rst_n),
    .token      ({direct_valid, direct_valid_s1}),
    .gate_enable(direct_load)
);

bind pzl_ted_lock pzl_gated_stage_checker #(
    .STAGES(TOKEN_STAGES + 1)
) u_pzl_ted_lock_gates (
    .clk        (clk),
    .rst_n      (rst_n),
    .token      ({token_valid, valid_s1}),
    .gate_enable(stage_load)
);

bind pzl_ted_lock pzl_ted_rmw_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NAME        ("lock word")
) u_pzl_ted_rmw_lock (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_valid   (u_lock_ram.rd_en),
    .rd_slot    (u_lock_ram.rd_addr),
    .owner_valid(u_lock_ram.rd_en),
    .owner_slot (u_lock_ram.rd_addr),
    .wr_valid   (u_lock_ram.wr_en),
    .wr_slot    (u_lock_ram.wr_addr)
);

bind pzl_ted_detect pzl_ted_rmw_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NAME        ("previous normalized sample")
) u_pzl_ted_rmw_prev (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_valid   (u_prev_ram.rd_en),
    .rd_slot    (u_prev_ram.rd_addr),
    .owner_valid(u_prev_ram.rd_en),
    .owner_slot (u_prev_ram.rd_addr),
    .wr_valid   (u_prev_ram.wr_en),
    .wr_slot    (u_prev_ram.wr_addr)
);

bind pzl_ted_loop pzl_ted_rmw_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NAME        ("integrator")
) u_pzl_ted_rmw_integ (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_valid   (u_integ_ram.rd_en),
    .rd_slot    (u_integ_ram.rd_addr),
    .owner_valid(u_integ_ram.rd_en),
    .owner_slot (u_integ_ram.rd_addr),
    .wr_valid   (u_integ_ram.wr_en),
    .wr_slot    (u_integ_ram.wr_addr)
);

bind pzl_ted pzl_ted_config_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_ted_config_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry_valid     (itp_valid && itp_ontime),
    .entry_slot      (itp_slot),
    .exit_valid      (ted_corr_valid),
    .exit_slot       (ted_corr_slot),
    .ctx_direct_apply(ctx_direct_apply),
    .config_rd_en    (u_entry.u_config_ram.rd_en),
    .config_rd_addr  (u_entry.u_config_ram.rd_addr),
    .config_wr_en    (u_entry.u_config_ram.wr_en),
    .config_wr_addr  (u_entry.u_config_ram.wr_addr)
);

bind pzl_demod pzl_ted_owed_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_ted_owed_checker (
    .clk        (clk),
    .rst_n      (rst_n_sync),
    .ctx_pending(ctx_pending),
    .owed       (u_ted.u_entry.config_owed)
);
