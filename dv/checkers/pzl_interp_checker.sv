module pzl_interp_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic context_read,
    input logic [$clog2(NUM_CARRIERS)-1:0] context_read_slot,
    input logic context_write,
    input logic [$clog2(NUM_CARRIERS)-1:0] context_write_slot,
    input logic head_read,
    input logic [$clog2(NUM_CARRIERS)-1:0] head_read_slot,
    input logic head_write,
    input logic [$clog2(NUM_CARRIERS)-1:0] head_write_slot,
    input logic mf_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] mf_slot,
    input logic mf_first,
    input logic [7:0] mf_scnt,
    input logic [NUM_CARRIERS-1:0] ctx_mark_pending,
    input logic [NUM_CARRIERS-1:0] ctx_direct_apply,
    input logic active_read,
    input logic [$clog2(NUM_CARRIERS)-1:0] active_read_slot,
    input logic active_write,
    input logic [$clog2(NUM_CARRIERS)-1:0] active_write_slot,
    input logic [NUM_CARRIERS-1:0] owed,
    input logic ted_corr_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] ted_corr_slot,
    input logic [7:0] ted_corr_target,
    input logic itp_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] itp_slot,
    input logic itp_first,
    input logic itp_apply,
    input logic itp_ontime,
    input logic [7:0] itp_scnt,
    input logic itp_mark_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] itp_mark_slot,
    input logic valid_s1,
    input logic strobe_s1,
    input logic first_s1,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_s1,
    input logic [7:0] scnt_s1,
    input logic [31:0] time_s1,
    input logic queue_nonempty_s1,
    input logic queue_hit_s1,
    input logic [7:0] head_target_s1,
    input logic valid_s4,
    input logic [31:0] width_s4,
    input logic corr_push_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] corr_push_slot,
    input logic [7:0] corr_push_target,
    input logic push_full
);

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SPACING_W = $clog2(NUM_CARRIERS) + 1;
  localparam HALF_RANGE = 1 << (PZL_SCNT_W - 1);

  // per-carrier history seen by the checker
  logic [NUM_CARRIERS-1:0] seen_token;
  logic [SPACING_W-1:0] since_token[NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] seen_read;
  logic [PZL_SCNT_W-1:0] last_read_scnt[NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] seen_strobe;
  logic [NUM_CARRIERS-1:0] last_ontime;
  logic [PZL_SCNT_W-1:0] last_strobe_scnt[NUM_CARRIERS];
  logic [PZL_SCNT_W-1:0] ontime_scnt[NUM_CARRIERS][PZL_CORR_QUEUE];
  logic [PZL_CORR_QUEUE-1:0] ontime_seen[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_token  <= '0;
      seen_read   <= '0;
      seen_strobe <= '0;
      last_ontime <= '0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        since_token[carrier] <= '0;
        ontime_seen[carrier] <= '0;
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (mf_valid && mf_slot == SLOT_W'(carrier)) begin
          seen_token[carrier]  <= 1'b1;
          since_token[carrier] <= SPACING_W'(1);
        end else if (since_token[carrier] != SPACING_W'(NUM_CARRIERS)) begin
          since_token[carrier] <= since_token[carrier] + 1'b1;
        end
      end
      if (valid_s1) begin
        seen_read[slot_s1]      <= 1'b1;
        last_read_scnt[slot_s1] <= scnt_s1;
      end
      if (itp_valid) begin
        seen_strobe[itp_slot]      <= 1'b1;
        last_ontime[itp_slot]      <= itp_ontime;
        last_strobe_scnt[itp_slot] <= itp_scnt;
        if (itp_ontime) begin
          for (int entry = PZL_CORR_QUEUE - 1; entry > 0; entry--) begin
            ontime_scnt[itp_slot][entry] <= ontime_scnt[itp_slot][entry-1];
          end
          ontime_scnt[itp_slot][0] <= itp_scnt;
          ontime_seen[itp_slot] <= {ontime_seen[itp_slot][PZL_CORR_QUEUE-2:0], 1'b1};
        end
      end
      if (mf_valid && mf_first) begin
        seen_strobe[mf_slot] <= 1'b0;
      end
    end
  end

  // context word and queue head in flight between read and write-back
  logic [NUM_CARRIERS-1:0] context_open;
  logic [NUM_CARRIERS-1:0] head_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_open <= '0;
      head_open    <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (context_read && context_read_slot == SLOT_W'(carrier)) begin
          context_open[carrier] <= 1'b1;
        end else if (context_write && context_write_slot == SLOT_W'(carrier)) begin
          context_open[carrier] <= 1'b0;
        end
        if (head_read && head_read_slot == SLOT_W'(carrier)) begin
          head_open[carrier] <= 1'b1;
        end else if (head_write && head_write_slot == SLOT_W'(carrier)) begin
          head_open[carrier] <= 1'b0;
        end
      end
    end
  end

  property context_written_before_read;
    @(posedge clk) disable iff (!rst_n) context_read |-> !context_open[context_read_slot];
  endproperty
  assert property (context_written_before_read)
  else $error("pzl_interp: context of carrier %0d read before its write-back", context_read_slot);

  property head_written_before_read;
    @(posedge clk) disable iff (!rst_n) head_read |-> !head_open[head_read_slot];
  endproperty
  assert property (head_written_before_read)
  else $error("pzl_interp: queue head of carrier %0d read before its update", head_read_slot);

  // same-carrier spacing at the read-modify-write
  property token_spacing;
    @(posedge clk) disable iff (!rst_n)
      mf_valid && seen_token[mf_slot] |-> since_token[mf_slot] >= SPACING_W'(NUM_CARRIERS);
  endproperty
  assert property (token_spacing)
  else $error("pzl_interp: tokens of carrier %0d closer than %0d cycles", mf_slot, NUM_CARRIERS);

  // nco ranges
  property mu_in_range;
    @(posedge clk) disable iff (!rst_n) strobe_s1 |-> time_s1 < PZL_ITP_ONE;
  endproperty
  assert property (mu_in_range)
  else $error("pzl_interp: mu outside [0, 1)");

  property width_clamped;
    @(posedge clk) disable iff (!rst_n) valid_s4 |-> width_s4 >= PZL_ITP_ONE;
  endproperty
  assert property (width_clamped)
  else $error("pzl_interp: W below 1.0");

  // strobe sequence per carrier
  property one_interpolant_per_sample;
    @(posedge clk) disable iff (!rst_n)
      itp_valid && seen_strobe[itp_slot] |-> itp_scnt != last_strobe_scnt[itp_slot];
  endproperty
  assert property (one_interpolant_per_sample)
  else $error("pzl_interp: two interpolants from sample %0d of carrier %0d", itp_scnt, itp_slot);

  property parity_alternates;
    @(posedge clk) disable iff (!rst_n)
      itp_valid |-> (itp_first ? itp_ontime : (itp_ontime != last_ontime[itp_slot]));
  endproperty
  assert property (parity_alternates)
  else $error("pzl_interp: mid and on-time out of order on carrier %0d", itp_slot);

  property first_strobe_flagged;
    @(posedge clk) disable iff (!rst_n) itp_valid |-> itp_first == !seen_strobe[itp_slot];
  endproperty
  assert property (first_strobe_flagged)
  else $error("pzl_interp: itp_first wrong on carrier %0d", itp_slot);

  property apply_on_ontime;
    @(posedge clk) disable iff (!rst_n) itp_valid && itp_apply |-> itp_ontime;
  endproperty
  assert property (apply_on_ontime)
  else $error("pzl_interp: apply on a mid interpolant");

  property mark_while_pending;
    @(posedge clk) disable iff (!rst_n) itp_mark_valid |-> ctx_mark_pending[itp_mark_slot];
  endproperty
  assert property (mark_while_pending)
  else $error("pzl_interp: mark without a pending commit");

  // active configuration array
  property active_read_write_rows;
    @(posedge clk) disable iff (!rst_n)
      active_read && active_write |-> active_read_slot != active_write_slot;
  endproperty
  assert property (active_read_write_rows)
  else $error("pzl_interp: active row %0d written and read in one cycle", active_write_slot);

  // every owed row is written before the load window of its direct apply ends
  localparam LOAD_LAG = 2 * NUM_CARRIERS;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_owed
    property owed_within_window;
      @(posedge clk) disable iff (!rst_n) ctx_direct_apply[carrier] |-> ##(LOAD_LAG + 1) !owed[carrier];
    endproperty
    assert property (owed_within_window)
    else $error("pzl_interp: carrier %0d still owes its direct load after the window", carrier);

    // the strobe enable of an owing carrier comes from the shadow, which a mark must not see
    property no_mark_while_owed;
      @(posedge clk) disable iff (!rst_n) itp_mark_valid && itp_mark_slot == carrier |-> !owed[carrier];
    endproperty
    assert property (no_mark_while_owed)
    else $error("pzl_interp: mark of carrier %0d while it owes a direct load", carrier);

    property owed_only_after_apply;
      @(posedge clk) disable iff (!rst_n)
        !owed[carrier] && !ctx_direct_apply[carrier] |=> !owed[carrier];
    endproperty
    assert property (owed_only_after_apply)
    else $error("pzl_interp: carrier %0d owes a load without a direct apply", carrier);
  end

  // correction queue
  property queue_no_overflow;
    @(posedge clk) disable iff (!rst_n) corr_push_valid |-> !push_full;
  endproperty
  assert property (queue_no_overflow)
  else $error("pzl_interp: correction queue of carrier %0d overflows", corr_push_slot);

  wire reading_push_slot = valid_s1 && slot_s1 == corr_push_slot;
  wire [PZL_SCNT_W-1:0] passed_scnt = reading_push_slot ? scnt_s1 : last_read_scnt[corr_push_slot];
  wire [PZL_SCNT_W-1:0] push_lead = corr_push_target - passed_scnt;
  wire push_tracked = reading_push_slot || seen_read[corr_push_slot];

  property correction_in_time;
    @(posedge clk) disable iff (!rst_n)
      corr_push_valid && push_tracked |-> push_lead != '0 && push_lead < PZL_SCNT_W'(HALF_RANGE);
  endproperty
  assert property (correction_in_time)
  else
    $error(
        "pzl_interp: correction for sample %0d of carrier %0d arrived after it",
        corr_push_target,
        corr_push_slot
    );

  // L_T: every target is an on-time sample plus L_T, and no target is skipped
  logic target_matches;

  always_comb begin
    target_matches = 1'b0;
    for (int entry = 0; entry < PZL_CORR_QUEUE; entry++) begin
      if (ontime_seen[ted_corr_slot][entry] &&
          ted_corr_target == ontime_scnt[ted_corr_slot][entry] + PZL_SCNT_W'(PZL_ITP_L_T)) begin
        target_matches = 1'b1;
      end
    end
  end

  property correction_target;
    @(posedge clk) disable iff (!rst_n) ted_corr_valid |-> target_matches;
  endproperty
  assert property (correction_target)
  else
    $error(
        "pzl_interp: correction target %0d of carrier %0d is not an on-time sample plus L_T",
        ted_corr_target,
        ted_corr_slot
    );

  wire [PZL_SCNT_W-1:0] head_lead = head_target_s1 - scnt_s1;

  property head_not_skipped;
    @(posedge clk) disable iff (!rst_n)
      valid_s1 && !first_s1 && queue_nonempty_s1 |-> head_lead < PZL_SCNT_W'(HALF_RANGE);
  endproperty
  assert property (head_not_skipped)
  else $error("pzl_interp: carrier %0d passed correction target %0d", slot_s1, head_target_s1);

  property head_used_at_target;
    @(posedge clk) disable iff (!rst_n)
      valid_s1 && !first_s1 && queue_nonempty_s1 && head_lead == '0 |-> queue_hit_s1;
  endproperty
  assert property (head_used_at_target)
  else $error("pzl_interp: correction not used at its target on carrier %0d", slot_s1);

endmodule

bind pzl_interp pzl_interp_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_interp_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .context_read      (u_context.rd_en),
    .context_read_slot (u_context.rd_addr),
    .context_write     (u_context.wr_en),
    .context_write_slot(u_context.wr_addr),
    .head_read         (u_queue.valid_s0),
    .head_read_slot    (u_queue.slot_s0),
    .head_write        (u_queue.valid_s1),
    .head_write_slot   (u_queue.slot_s1),
    .mf_valid         (mf_valid),
    .mf_slot          (mf_slot),
    .mf_first         (mf_first),
    .mf_scnt          (mf_scnt),
    .ctx_mark_pending (ctx_mark_pending),
    .ctx_direct_apply (ctx_direct_apply),
    .active_read      (u_active.rd_en),
    .active_read_slot (u_active.rd_addr),
    .active_write     (u_active.wr_en),
    .active_write_slot(u_active.wr_addr),
    .owed             (u_cfg_load.owed),
    .ted_corr_valid   (ted_corr_valid),
    .ted_corr_slot    (ted_corr_slot),
    .ted_corr_target  (ted_corr_target),
    .itp_valid        (itp_valid),
    .itp_slot         (itp_slot),
    .itp_first        (itp_first),
    .itp_apply        (itp_apply),
    .itp_ontime       (itp_ontime),
    .itp_scnt         (itp_scnt),
    .itp_mark_valid   (itp_mark_valid),
    .itp_mark_slot    (itp_mark_slot),
    .valid_s1         (valid_s1),
    .strobe_s1        (strobe_s1),
    .first_s1         (first_s1),
    .slot_s1          (slot_s1),
    .scnt_s1          (scnt_s1),
    .time_s1          (time_s1),
    .queue_nonempty_s1(u_queue.nonempty_s1),
    .queue_hit_s1     (queue_hit_s1),
    .head_target_s1   (u_queue.head_target_s1),
    .valid_s4         (valid_s4),
    .width_s4         (width_s4),
    .corr_push_valid  (u_queue.push_valid),
    .corr_push_slot   (u_queue.push_slot),
    .corr_push_target (u_queue.push_target),
    .push_full        (u_queue.push_full)
);
