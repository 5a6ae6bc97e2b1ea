module pzl_cover_points #(
    parameter NUM_CARRIERS = 32
) (
    input logic                           clk,
    input logic                           rst_n_sync,

    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic [15:0]                    paddr,
    input logic [31:0]                    pwdata,
    input logic                           pready,
    input logic                           pslverr,

    input logic                           s_axis_tvalid,
    input logic                           s_axis_tready,
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic [63:0]                    m_axis_tdata,

    input logic [NUM_CARRIERS-1:0]        ctx_pending,
    input logic [NUM_CARRIERS-1:0]        ctx_direct_apply,
    input logic                           ing_gap_valid,
    input logic                           ing_slot_error,
    input logic                           ing_resync_busy,
    input logic [5*NUM_CARRIERS-1:0]      fifo_count
);

  `include "pzl_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam [31:0] STEP_RATIO_2_2 = 32'h4666_6666;
  localparam [31:0] STEP_RATIO_4_0 = 32'h8000_0000;

  // apb writes as the register map defines them
  wire        write_done     = psel && penable && pready && pwrite;
  wire        write_accepted = write_done && !pslverr;
  wire [15:0] carrier_offset = paddr - PZL_CARRIER_BASE;
  wire        carrier_space  = paddr >= PZL_CARRIER_BASE
                               && 32'(paddr) < 32'(PZL_CARRIER_BASE) + PZL_CARRIER_STRIDE * NUM_CARRIERS;
  wire [SLOT_W-1:0] write_carrier = carrier_offset[6+:SLOT_W];
  wire        cfg_write      = write_accepted && carrier_space && paddr[5:0] == PZL_CREG_CFG;
  wire        step_write     = write_accepted && carrier_space && paddr[5:0] == PZL_CREG_STEP;
  wire        commit_write   = write_accepted && paddr == PZL_REG_COMMIT;
  wire        resync_write   = write_accepted && paddr == PZL_REG_CTRL && pwdata[0];
  wire        shadow_refused = write_done && pslverr && carrier_space && paddr[5:0] <= PZL_CREG_RING
                               && ctx_pending[write_carrier];

  // input activity, for an empty pipeline and a reset under traffic
  wire       accepted = s_axis_tvalid && s_axis_tready;
  logic [8:0] quiet_cycles;
  wire       pipeline_empty = 32'(quiet_cycles) >= PZL_DRAIN_CYCLES;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      quiet_cycles <= '0;
    end else if (accepted) begin
      quiet_cycles <= '0;
    end else if (!pipeline_empty) begin
      quiet_cycles <= quiet_cycles + 1'b1;
    end
  end

  // configuration per carrier: shadow, frozen at the commit, active after it
  logic [7:0]  shadow_cfg  [NUM_CARRIERS];
  logic [31:0] shadow_step [NUM_CARRIERS];
  logic [7:0]  commit_cfg  [NUM_CARRIERS];
  logic [31:0] commit_step [NUM_CARRIERS];
  logic [7:0]  active_cfg  [NUM_CARRIERS];
  logic [31:0] active_step [NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] pending_q;
  logic [NUM_CARRIERS-1:0] direct_q;
  logic [NUM_CARRIERS-1:0] empty_at_direct;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        shadow_cfg[c]  <= 8'h22;
        shadow_step[c] <= STEP_RATIO_4_0;
        commit_cfg[c]  <= 8'h22;
        commit_step[c] <= STEP_RATIO_4_0;
        active_cfg[c]  <= 8'h22;
        active_step[c] <= STEP_RATIO_4_0;
      end
      pending_q       <= '0;
      direct_q        <= '0;
      empty_at_direct <= '0;
    end else begin
      pending_q <= ctx_pending;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        // a direct apply clears pending only after the units' load lag
        if (ctx_direct_apply[c]) direct_q[c] <= 1'b1;
        else if (pending_q[c] && !ctx_pending[c]) direct_q[c] <= 1'b0;
        if (cfg_write && write_carrier == SLOT_W'(c)) shadow_cfg[c] <= pwdata[7:0];
        if (step_write && write_carrier == SLOT_W'(c)) shadow_step[c] <= pwdata;
        if (commit_write && pwdata[c] && !ctx_pending[c]) begin
          commit_cfg[c]  <= shadow_cfg[c];
          commit_step[c] <= shadow_step[c];
        end
        if (ctx_direct_apply[c]) empty_at_direct[c] <= pipeline_empty;
        if (pending_q[c] && !ctx_pending[c]) begin
          active_cfg[c]  <= commit_cfg[c];
          active_step[c] <= commit_step[c];
        end
      end
    end
  end

  // commit cases, decided when pending clears. A disable clears through the direct apply once the
  // carrier is idle, so it is told apart by the enable alone, and direct_q holds from the direct
  // apply to the end of its load lag.
  logic [NUM_CARRIERS-1:0] done_marked_change;
  logic [NUM_CARRIERS-1:0] done_marked_disable;
  logic [NUM_CARRIERS-1:0] done_enable;
  logic [NUM_CARRIERS-1:0] done_stays_disabled;
  logic [NUM_CARRIERS-1:0] done_direct_running;
  logic [NUM_CARRIERS-1:0] done_direct_empty;
  logic [NUM_CARRIERS-1:0] commit_ignored;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic done;
      logic was_on;
      logic will_on;
      done    = pending_q[c] && !ctx_pending[c];
      was_on  = active_cfg[c][PZL_CFG_ENABLE_BIT];
      will_on = commit_cfg[c][PZL_CFG_ENABLE_BIT];
      done_marked_change[c]  = done && !direct_q[c] && was_on && will_on;
      done_marked_disable[c] = done && was_on && !will_on;
      done_enable[c]         = done && direct_q[c] && !was_on && will_on;
      done_stays_disabled[c] = done && direct_q[c] && !was_on && !will_on;
      done_direct_running[c] = done && direct_q[c] && !empty_at_direct[c];
      done_direct_empty[c]   = done && direct_q[c] && empty_at_direct[c];
      commit_ignored[c]      = commit_write && pwdata[c] && ctx_pending[c];
    end
  end

  // output beats with the configuration of their carrier
  wire              beat       = m_axis_tvalid && m_axis_tready;
  wire [1:0]        beat_mod   = m_axis_tdata[PZL_BEAT_MOD_LSB+:2];
  wire [SLOT_W-1:0] beat_slot  = m_axis_tdata[PZL_BEAT_CARRIER_LSB+:SLOT_W];
  wire [7:0]        beat_cfg   = active_cfg[beat_slot];
  wire [1:0]        beat_mu    = beat_cfg[PZL_CFG_MU_LSB+:2];
  wire [31:0]       beat_step  = active_step[beat_slot];

  // fifo level per carrier
  logic any_full;
  logic any_emptied;
  logic [5*NUM_CARRIERS-1:0] fifo_count_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count;
    end
  end

  always_comb begin
    any_full    = 1'b0;
    any_emptied = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (32'(fifo_count[5*c+:5]) == PZL_FIFO_DEPTH) any_full = 1'b1;
      if (fifo_count[5*c+:5] == 5'd0 && fifo_count_q[5*c+:5] != 5'd0) any_emptied = 1'b1;
    end
  end

  // modulation and detector mode
  c_mod_bpsk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mod == PZL_MOD_BPSK);
  c_mod_qpsk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mod == PZL_MOD_QPSK);
  c_mod_8psk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mod == PZL_MOD_8PSK);
  c_mod_16apsk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mod == PZL_MOD_16APSK);
  c_mu_plus_one: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mu == PZL_MU_PLUS1);
  c_mu_zero: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mu == PZL_MU_ZERO);
  c_mu_minus_one: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_mu == PZL_MU_MINUS1);

  // ratio edges, within one step of the exact value
  c_ratio_2_2: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_step >= STEP_RATIO_2_2 - 1 && beat_step <= STEP_RATIO_2_2 + 1);
  c_ratio_4_0: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && beat_step >= STEP_RATIO_4_0 - 1 && beat_step <= STEP_RATIO_4_0 + 1);

  // commit cases
  c_commit_marked: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |done_marked_change);
  c_commit_marked_disable: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |done_marked_disable);
  c_commit_enable: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |done_enable);
  c_commit_stays_disabled: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |done_stays_disabled);
  c_commit_direct_running: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |done_direct_running);
  c_commit_direct_empty: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |done_direct_empty);
  c_commit_ignored: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |commit_ignored);
  c_shadow_refused: cover property (@(posedge clk) disable iff (!rst_n_sync)
      shadow_refused);

  // stream events
  c_resync_under_traffic: cover property (@(posedge clk) disable iff (!rst_n_sync)
      resync_write && !pipeline_empty);
  c_resync_done: cover property (@(posedge clk) disable iff (!rst_n_sync)
      $fell(ing_resync_busy));
  c_gap: cover property (@(posedge clk) disable iff (!rst_n_sync)
      ing_gap_valid);
  c_slot_error: cover property (@(posedge clk) disable iff (!rst_n_sync)
      ing_slot_error);
  c_drop: cover property (@(posedge clk) disable iff (!rst_n_sync)
      beat && m_axis_tdata[PZL_BEAT_DROP_BIT]);
  c_fifo_full: cover property (@(posedge clk) disable iff (!rst_n_sync)
      any_full);
  c_fifo_emptied: cover property (@(posedge clk) disable iff (!rst_n_sync)
      any_emptied);

  // reset while samples flow, with plain flops that only look one edge back
  logic [6:0] since_sample;
  wire        flowing = since_sample != '1;
  logic       clock_seen = 1'b0;
  logic       sync_q;
  logic       flowing_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      since_sample <= '1;
    end else if (accepted) begin
      since_sample <= '0;
    end else if (flowing) begin
      since_sample <= since_sample + 1'b1;
    end
  end

  always @(posedge clk) begin
    clock_seen <= 1'b1;
    sync_q     <= rst_n_sync;
    flowing_q  <= flowing;
  end

  c_reset_under_traffic: cover property (@(posedge clk)
      clock_seen && !rst_n_sync && sync_q && flowing_q);

endmodule

bind pzl_demod pzl_cover_points #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_cover_points (
    .clk             (clk),
    .rst_n_sync      (rst_n_sync),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .ctx_pending     (ctx_pending),
    .ctx_direct_apply(ctx_direct_apply),
    .ing_gap_valid   (ing_gap_valid),
    .ing_slot_error  (ing_slot_error),
    .ing_resync_busy (ing_resync_busy),
    .fifo_count      (u_ctx.u_egress.count_flat)
);
