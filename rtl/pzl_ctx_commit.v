module pzl_ctx_commit #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,

    input  wire                            ctx_commit_write,
    input  wire [NUM_CARRIERS-1:0]         ctx_commit_data,
    input  wire [32*NUM_CARRIERS-1:0]      ctx_shadow_cfg,

    // apply reports
    input  wire                            ing_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ing_applied_slot,
    input  wire                            mf_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] mf_applied_slot,
    input  wire                            itp_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] itp_applied_slot,
    input  wire                            ted_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ted_applied_slot,
    input  wire                            cpr_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] cpr_applied_slot,
    input  wire                            dmp_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] dmp_applied_slot,
    input  wire                            ctx_fifo_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ctx_fifo_applied_slot,

    input  wire                            ing_idle,

    output wire [NUM_CARRIERS-1:0]         ctx_pending,
    output wire [NUM_CARRIERS-1:0]         ctx_mark_pending,
    output reg  [NUM_CARRIERS-1:0]         ctx_direct_apply,
    output wire                            ctx_align_hold,
    output wire [NUM_CARRIERS-1:0]         ctx_carrier_idle
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam [PZL_CTX_DRAIN_W-1:0] DRAIN       = PZL_DRAIN_CYCLES;

  // the ingress reports a disable two cycles after it accepts the sample, so the timer is shortened to match
  localparam [PZL_CTX_DRAIN_W-1:0] DRAIN_START = PZL_DRAIN_CYCLES - 1 - PZL_CTX_ING_REPORT_LAT;
  localparam [PZL_CTX_HOLD_W-1:0]  HOLD_START  = PZL_DIRECT_LAT;

  // units write owed active rows within this many cycles of a direct apply
  localparam [31:0] LOAD_LAG = 2 * NUM_CARRIERS;
  localparam LOAD_W = $clog2(LOAD_LAG + 1);
  localparam [LOAD_W-1:0] LOAD_START = LOAD_LAG[LOAD_W-1:0];
  localparam [LOAD_W-1:0] LOAD_LAST = 1;

  // empty pipeline
  reg  [PZL_CTX_DRAIN_W-1:0] idle_run_q;
  reg  [PZL_CTX_DRAIN_W-1:0] idle_run_d;
  wire                       empty_d;

  always @(*) begin
    if (!ing_idle) begin
      idle_run_d = {PZL_CTX_DRAIN_W{1'b0}};
    end else if (idle_run_q == DRAIN) begin
      idle_run_d = DRAIN;
    end else begin
      idle_run_d = idle_run_q + 1'b1;
    end
  end

  assign empty_d = idle_run_d == DRAIN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q <= {PZL_CTX_DRAIN_W{1'b0}};
    end else begin
      idle_run_q <= idle_run_d;
    end
  end

  // per carrier
  wire [NUM_CARRIERS-1:0] direct_apply_d;

  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_carrier
      wire                        shadow_enable;
      wire [PZL_CTX_REPORT_W-1:0] report_now;
      wire [PZL_CTX_REPORT_W-1:0] report_seen;
      wire                        commit_set;
      wire                        marked_done;
      wire                        clear;
      wire                        disable_applied;
      wire                        loading;
      wire                        load_done;
      reg  [LOAD_W-1:0]           load_q;
      reg                         pending_q;
      reg  [PZL_CTX_REPORT_W-1:0] report_q;
      reg                         enabled_q;
      reg                         enabled_d;
      reg  [PZL_CTX_DRAIN_W-1:0]  drain_q;
      reg  [PZL_CTX_DRAIN_W-1:0]  drain_d;

      assign shadow_enable = ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT];

      assign report_now[PZL_CTX_REPORT_ING]  = ing_applied_valid && (ing_applied_slot == c);
      assign report_now[PZL_CTX_REPORT_MF]   = mf_applied_valid && (mf_applied_slot == c);
      assign report_now[PZL_CTX_REPORT_ITP]  = itp_applied_valid && (itp_applied_slot == c);
      assign report_now[PZL_CTX_REPORT_TED]  = ted_applied_valid && (ted_applied_slot == c);
      assign report_now[PZL_CTX_REPORT_CPR]  = cpr_applied_valid && (cpr_applied_slot == c);
      assign report_now[PZL_CTX_REPORT_DMP]  = dmp_applied_valid && (dmp_applied_slot == c);
      assign report_now[PZL_CTX_REPORT_FIFO] = ctx_fifo_applied_valid && (ctx_fifo_applied_slot == c);
      assign report_seen = report_q | report_now;
      assign ctx_pending[c] = pending_q;
      assign ctx_mark_pending[c] = pending_q && !loading && !ctx_direct_apply[c];

      // pending set and clear
      assign loading     = load_q != {LOAD_W{1'b0}};
      assign load_done   = load_q == LOAD_LAST;
      assign commit_set  = ctx_commit_write && ctx_commit_data[c] && !pending_q;
      assign marked_done = pending_q && !loading && shadow_enable && (&report_seen);
      assign clear       = marked_done || load_done;

      // the shadows stay locked while the units write their owed rows
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_q <= {LOAD_W{1'b0}};
        end else if (ctx_direct_apply[c]) begin
          load_q <= LOAD_START;
        end else if (loading) begin
          load_q <= load_q - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
          report_q        <= {PZL_CTX_REPORT_W{1'b0}};
        end else begin
          pending_q <= commit_set || (pending_q && !clear);
          if (pending_q && !clear) begin
            report_q <= report_seen;
          end else begin
            report_q <= {PZL_CTX_REPORT_W{1'b0}};
          end
        end
      end

      // enable and drain timer
      assign disable_applied = pending_q && !shadow_enable && report_now[PZL_CTX_REPORT_ING];

      always @(*) begin
        enabled_d = enabled_q;
        drain_d   = drain_q;
        if (ctx_direct_apply[c]) begin
          enabled_d = shadow_enable;
          drain_d   = {PZL_CTX_DRAIN_W{1'b0}};
        end else if (disable_applied) begin
          enabled_d = 1'b0;
          drain_d   = DRAIN_START;
        end else if (drain_q != {PZL_CTX_DRAIN_W{1'b0}}) begin
          drain_d = drain_q - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enabled_q <= 1'b0;
          drain_q   <= {PZL_CTX_DRAIN_W{1'b0}};
        end else begin
          enabled_q <= enabled_d;
          drain_q   <= drain_d;
        end
      end

      assign ctx_carrier_idle[c] = !enabled_q && (drain_q == {PZL_CTX_DRAIN_W{1'b0}});

      // qualifies for direct apply in the next cycle
      assign direct_apply_d[c] = pending_q && !clear && !loading && !ctx_direct_apply[c]
                                 && ((!enabled_d && (drain_d == {PZL_CTX_DRAIN_W{1'b0}})) || empty_d);
    end
  endgenerate

  // direct apply and alignment hold
  reg [PZL_CTX_HOLD_W-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_direct_apply <= {NUM_CARRIERS{1'b0}};
      hold_q           <= {PZL_CTX_HOLD_W{1'b0}};
    end else begin
      ctx_direct_apply <= direct_apply_d;
      if (|direct_apply_d) begin
        hold_q <= HOLD_START;
      end else if (hold_q != {PZL_CTX_HOLD_W{1'b0}}) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  assign ctx_align_hold = hold_q != {PZL_CTX_HOLD_W{1'b0}};

endmodule
