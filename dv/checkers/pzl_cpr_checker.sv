module pzl_cpr_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ted_pre_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] ted_pre_slot,
    input logic ted_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] ted_slot,
    input logic ted_first,
    input logic ted_apply,
    input logic ted_tlock,
    input logic cpr_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] cpr_slot,
    input logic cpr_first,
    input logic cpr_apply,
    input logic cpr_tlock,
    input logic cpr_clock,
    input logic cpr_applied_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] cpr_applied_slot,
    input logic [NUM_CARRIERS-1:0] cpr_lock,
    input logic [NUM_CARRIERS-1:0] cpr_acquiring,
    input logic valid_s0,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_s0,
    input logic apply_s0,
    input logic write_s14,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_s14,
    input logic write_s15,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_s15,
    input logic [NUM_CARRIERS-1:0] ctx_direct_apply,
    input logic [NUM_CARRIERS-1:0] owed,
    input logic load_valid_s0,
    input logic [$clog2(NUM_CARRIERS)-1:0] load_slot_s0
);

  `include "pzl_defs.vh"
  `include "pzl_cpr_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam SPACING_W = $clog2(SPACING) + 1;

  // cycles since the last read and the last write of each carrier
  logic [SPACING_W-1:0] since_read[NUM_CARRIERS];
  logic [SPACING_W-1:0] since_write[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        since_read[carrier]  <= SPACING_W'(SPACING);
        since_write[carrier] <= SPACING_W'(SPACING);
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (valid_s0 && slot_s0 == SLOT_W'(carrier)) begin
          since_read[carrier] <= SPACING_W'(1);
        end else if (since_read[carrier] != SPACING_W'(SPACING)) begin
          since_read[carrier] <= since_read[carrier] + 1'b1;
        end
        if (write_s14 && slot_s14 == SLOT_W'(carrier)) begin
          since_write[carrier] <= SPACING_W'(1);
        end else if (since_write[carrier] != SPACING_W'(SPACING)) begin
          since_write[carrier] <= since_write[carrier] + 1'b1;
        end
      end
    end
  end

  // the loop state of a carrier is read again only after its write
  pzl_cpr_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s0 |-> since_read[slot_s0] == SPACING_W'(SPACING))
  else $error("pzl_cpr: carrier %0d read again after %0d cycles", slot_s0, since_read[slot_s0]);

  pzl_cpr_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_s14 |-> since_write[slot_s14] == SPACING_W'(SPACING))
  else $error("pzl_cpr: carrier %0d written again after %0d cycles", slot_s14, since_write[slot_s14]);

  // fixed latency
  pzl_cpr_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    ted_valid |-> ##PZL_CPR_LAT (cpr_valid && cpr_slot == $past(ted_slot, PZL_CPR_LAT)
                                 && cpr_first == $past(ted_first, PZL_CPR_LAT)
                                 && cpr_apply == $past(ted_apply, PZL_CPR_LAT)
                                 && cpr_tlock == $past(ted_tlock, PZL_CPR_LAT)))
  else $error("pzl_cpr: token of slot %0d not delivered after %0d cycles", $past(ted_slot, PZL_CPR_LAT), PZL_CPR_LAT);

  pzl_cpr_no_extra_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpr_valid |-> $past(ted_valid, PZL_CPR_LAT))
  else $error("pzl_cpr: token without an input token");

  // cycles since reset, so that $past never looks into the reset
  reg [4:0] cycles_since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 5'd0;
    end else if (cycles_since_reset != 5'd31) begin
      cycles_since_reset <= cycles_since_reset + 5'd1;
    end
  end

  pzl_cpr_apply_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_since_reset == 5'd0
    || cpr_applied_valid == $past(valid_s0 && apply_s0)
    && (!cpr_applied_valid || cpr_applied_slot == $past(slot_s0)))
  else $error("pzl_cpr: apply report does not match the loaded token");

  // early slot of the next token
  pzl_cpr_pre_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_since_reset == 5'd0 || ted_valid == $past(ted_pre_valid)
    && (!ted_valid || ted_slot == $past(ted_pre_slot)))
  else $error("pzl_cpr: token of slot %0d without its early slot", ted_slot);

  // a context read is issued only after the write of the carrier's previous token
  logic [NUM_CARRIERS-1:0] context_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_open <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (ted_pre_valid && ted_pre_slot == SLOT_W'(carrier)) begin
          context_open[carrier] <= 1'b1;
        end else if (write_s14 && slot_s14 == SLOT_W'(carrier)) begin
          context_open[carrier] <= 1'b0;
        end
      end
    end
  end

  pzl_cpr_context_rmw :
  assert property (@(posedge clk) disable iff (!rst_n)
    ted_pre_valid |-> !context_open[ted_pre_slot])
  else $error("pzl_cpr: context of carrier %0d read before its previous write", ted_pre_slot);

  // the state is written a fixed time after its read, within the spacing of a carrier's tokens
  pzl_cpr_write_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_since_reset < PZL_CPR_WRITE_STAGE
    || write_s14 == $past(valid_s0, PZL_CPR_WRITE_STAGE)
    && (!write_s14 || slot_s14 == $past(slot_s0, PZL_CPR_WRITE_STAGE)))
  else $error("pzl_cpr: write of slot %0d not %0d cycles after its read", slot_s14, PZL_CPR_WRITE_STAGE);

  initial begin
    if (PZL_CPR_WRITE_STAGE > SPACING - 2) begin
      $error("pzl_cpr: write in s%0d does not close within %0d cycles", PZL_CPR_WRITE_STAGE, SPACING - 2);
    end
  end

  // acquisition flag moves only with a write of its carrier
  for (genvar index = 0; index < NUM_CARRIERS; index++) begin : g_acquiring
    pzl_cpr_acquiring_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      $changed(cpr_acquiring[index]) |-> $past(write_s15 && slot_s15 == SLOT_W'(index)))
    else $error("pzl_cpr: acquisition flag of carrier %0d changed without a write", index);
  end

  // the lock on the token is computed ahead of the state write and must match the readback
  localparam CLOCK_TO_READBACK = PZL_CPR_READBACK_STAGE - PZL_CPR_OUT_STAGE + 1;

  pzl_cpr_clock_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cycles_since_reset > PZL_CPR_READBACK_STAGE && write_s15)
    |=> cpr_lock[$past(slot_s15)] == $past(cpr_clock, CLOCK_TO_READBACK))
  else $error("pzl_cpr: carrier %0d lock readback differs from its token", $past(slot_s15));

  // active array: no row is written and read in one cycle
  pzl_cpr_active_tile_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ted_pre_valid && load_valid_s0 && ted_pre_slot == load_slot_s0))
  else $error("pzl_cpr: active row %0d written and read in one cycle", load_slot_s0);

  // a direct apply keeps the commit pending for 2N cycles, and every owed row must be loaded by then
  localparam LOAD_LAG = 2 * NUM_CARRIERS;

  for (genvar index = 0; index < NUM_CARRIERS; index++) begin : g_owed
    pzl_cpr_owed_within_lag :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_direct_apply[index] |-> ##(LOAD_LAG + 1) !owed[index])
    else $error("pzl_cpr: carrier %0d still owes its active row when pending clears", index);
  end

endmodule

bind pzl_cpr pzl_cpr_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_cpr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ted_pre_valid    (ted_pre_valid),
    .ted_pre_slot     (ted_pre_slot),
    .ted_valid        (ted_valid),
    .ted_slot         (ted_slot),
    .ted_first        (ted_first),
    .ted_apply        (ted_apply),
    .ted_tlock        (ted_tlock),
    .cpr_valid        (cpr_valid),
    .cpr_slot         (cpr_slot),
    .cpr_first        (cpr_first),
    .cpr_apply        (cpr_apply),
    .cpr_tlock        (cpr_tlock),
    .cpr_clock        (cpr_clock),
    .cpr_applied_valid(cpr_applied_valid),
    .cpr_applied_slot (cpr_applied_slot),
    .cpr_lock         (cpr_lock),
    .cpr_acquiring    (cpr_acquiring),
    .valid_s0         (valid_s0),
    .slot_s0          (slot_s0),
    .apply_s0         (apply_s0),
    .write_s14        (write_s14),
    .slot_s14         (slot_s14),
    .write_s15        (write_s15),
    .slot_s15         (slot_s15),
    .ctx_direct_apply (ctx_direct_apply),
    .owed             (owed),
    .load_valid_s0    (load_valid_s0),
    .load_slot_s0     (load_slot_s0)
);
