module pzl_ctx #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,

    // apb
    input  wire                            psel,
    input  wire                            penable,
    input  wire                            pwrite,
    input  wire [15:0]                     paddr,
    input  wire [31:0]                     pwdata,
    input  wire [3:0]                      pstrb,
    // pprot is not decoded
    // verilator lint_off UNUSEDSIGNAL
    input  wire [2:0]                      pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0]                     prdata,
    output wire                            pready,
    output wire                            pslverr,

    // output stream and interrupt
    output wire                            m_axis_tvalid,
    input  wire                            m_axis_tready,
    output wire [63:0]                     m_axis_tdata,
    output wire                            irq,

    // ingress
    input  wire                            ing_gap_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ing_gap_slot,
    input  wire                            ing_slot_error,
    input  wire                            ing_aligned,
    input  wire                            ing_resync_busy,
    input  wire                            ing_idle,
    input  wire                            ing_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ing_applied_slot,
    input  wire [NUM_CARRIERS-1:0]         ing_active_enable,
    input  wire [16*NUM_CARRIERS-1:0]      ing_agc_gain,

    // matched filter
    input  wire                            mf_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] mf_applied_slot,
    input  wire [3*NUM_CARRIERS-1:0]       mf_active_set,
    input  wire [15:0]                     mf_coef_rd_data,

    // interpolator
    input  wire                            itp_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] itp_applied_slot,

    // detector
    input  wire                            ted_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ted_applied_slot,
    input  wire [NUM_CARRIERS-1:0]         ted_lock,

    // carrier loop
    input  wire                            cpr_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] cpr_applied_slot,
    input  wire [NUM_CARRIERS-1:0]         cpr_lock,
    input  wire [NUM_CARRIERS-1:0]         cpr_acquiring,
    input  wire [32*NUM_CARRIERS-1:0]      cpr_freq,

    // demapper
    input  wire                            dmp_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input  wire                            dmp_apply,
    input  wire [23:0]                     dmp_llr,
    input  wire [3:0]                      dmp_hard,
    input  wire [1:0]                      dmp_mod,
    input  wire                            dmp_tlock,
    input  wire                            dmp_clock,
    input  wire                            dmp_applied_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] dmp_applied_slot,
    input  wire [16*NUM_CARRIERS-1:0]      dmp_esn0,

    // configuration
    output wire [32*NUM_CARRIERS-1:0]      ctx_shadow_cfg,
    output wire [32*NUM_CARRIERS-1:0]      ctx_shadow_step,
    output wire [32*NUM_CARRIERS-1:0]      ctx_shadow_tloop,
    output wire [24*NUM_CARRIERS-1:0]      ctx_shadow_tpull,
    output wire [32*NUM_CARRIERS-1:0]      ctx_shadow_cloop,
    output wire [32*NUM_CARRIERS-1:0]      ctx_shadow_cacq,
    output wire [11*NUM_CARRIERS-1:0]      ctx_shadow_ring,
    output wire [48*NUM_CARRIERS-1:0]      ctx_shadow_apsk,
    output wire [NUM_CARRIERS-1:0]         ctx_pending,
    output wire [NUM_CARRIERS-1:0]         ctx_mark_pending,
    output wire [NUM_CARRIERS-1:0]         ctx_direct_apply,
    output wire                            ctx_align_hold,
    output wire                            ctx_resync,
    output wire [31:0]                     ctx_agc,
    output wire [31:0]                     ctx_llr_scale,
    output wire [31:0]                     ctx_tlock,
    output wire [31:0]                     ctx_clock,
    output wire [31:0]                     ctx_rho_min,
    output wire [31:0]                     ctx_est,

    // coefficient memory
    output wire                            ctx_coef_wr_valid,
    output wire [2:0]                      ctx_coef_wr_set,
    output wire [4:0]                      ctx_coef_wr_index,
    output wire [15:0]                     ctx_coef_wr_data,
    output wire [2:0]                      ctx_coef_rd_set,
    output wire [4:0]                      ctx_coef_rd_index
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);

  wire                        ctx_commit_write;
  wire [NUM_CARRIERS-1:0]     ctx_commit_data;
  wire [NUM_CARRIERS-1:0]     ctx_carrier_idle;
  wire [15:0]                 ctx_slot_errors;
  wire [16*NUM_CARRIERS-1:0]  ctx_gaps;
  wire [16*NUM_CARRIERS-1:0]  ctx_drops;
  wire [PZL_IRQ_W-1:0]        ctx_irq_status;
  wire [PZL_IRQ_W-1:0]        ctx_irq_enable;
  wire                        ctx_slot_errors_clear;
  wire                        ctx_gaps_clear;
  wire                        ctx_drops_clear;
  wire [SLOT_W-1:0]           ctx_clear_slot;
  wire                        ctx_irq_status_write;
  wire                        ctx_irq_enable_write;
  wire [PZL_IRQ_W-1:0]        ctx_irq_write_data;
  wire                        ctx_drop_valid;
  wire [SLOT_W-1:0]           ctx_drop_slot;
  wire                        ctx_fifo_applied_valid;
  wire [SLOT_W-1:0]           ctx_fifo_applied_slot;
  wire                        ctx_ring_request;
  wire [PZL_RING_W-1:0]       ctx_ring_gamma;
  wire                        ctx_ring_done;
  wire [PZL_CTX_APSK_W-1:0]   ctx_ring_apsk;

  pzl_ctx_apb #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_apb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .ctx_shadow_cfg       (ctx_shadow_cfg),
      .ctx_shadow_step      (ctx_shadow_step),
      .ctx_shadow_tloop     (ctx_shadow_tloop),
      .ctx_shadow_tpull     (ctx_shadow_tpull),
      .ctx_shadow_cloop     (ctx_shadow_cloop),
      .ctx_shadow_cacq      (ctx_shadow_cacq),
      .ctx_shadow_ring      (ctx_shadow_ring),
      .ctx_shadow_apsk      (ctx_shadow_apsk),
      .ctx_ring_request     (ctx_ring_request),
      .ctx_ring_gamma       (ctx_ring_gamma),
      .ctx_ring_done        (ctx_ring_done),
      .ctx_ring_apsk        (ctx_ring_apsk),
      .ctx_agc              (ctx_agc),
      .ctx_llr_scale        (ctx_llr_scale),
      .ctx_tlock            (ctx_tlock),
      .ctx_clock            (ctx_clock),
      .ctx_rho_min          (ctx_rho_min),
      .ctx_est              (ctx_est),
      .ctx_resync           (ctx_resync),
      .ctx_coef_wr_valid    (ctx_coef_wr_valid),
      .ctx_coef_wr_set      (ctx_coef_wr_set),
      .ctx_coef_wr_index    (ctx_coef_wr_index),
      .ctx_coef_wr_data     (ctx_coef_wr_data),
      .ctx_coef_rd_set      (ctx_coef_rd_set),
      .ctx_coef_rd_index    (ctx_coef_rd_index),
      .mf_coef_rd_data      (mf_coef_rd_data),
      .mf_active_set        (mf_active_set),
      .ctx_pending          (ctx_pending),
      .ctx_carrier_idle     (ctx_carrier_idle),
      .ctx_commit_write     (ctx_commit_write),
      .ctx_commit_data      (ctx_commit_data),
      .ctx_slot_errors      (ctx_slot_errors),
      .ctx_gaps             (ctx_gaps),
      .ctx_drops            (ctx_drops),
      .ctx_irq_status       (ctx_irq_status),
      .ctx_irq_enable       (ctx_irq_enable),
      .ctx_slot_errors_clear(ctx_slot_errors_clear),
      .ctx_gaps_clear       (ctx_gaps_clear),
      .ctx_drops_clear      (ctx_drops_clear),
      .ctx_clear_slot       (ctx_clear_slot),
      .ctx_irq_status_write (ctx_irq_status_write),
      .ctx_irq_enable_write (ctx_irq_enable_write),
      .ctx_irq_write_data   (ctx_irq_write_data),
      .ing_aligned          (ing_aligned),
      .ing_resync_busy      (ing_resync_busy),
      .ing_active_enable    (ing_active_enable),
      .ing_agc_gain         (ing_agc_gain),
      .ted_lock             (ted_lock),
      .cpr_lock             (cpr_lock),
      .cpr_acquiring        (cpr_acquiring),
      .cpr_freq             (cpr_freq),
      .dmp_esn0             (dmp_esn0)
  );

  pzl_ctx_ring u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_request(ctx_ring_request),
      .ring_gamma  (ctx_ring_gamma),
      .ring_done   (ctx_ring_done),
      .ring_apsk   (ctx_ring_apsk)
  );

  pzl_ctx_commit #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_commit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx_commit_write      (ctx_commit_write),
      .ctx_commit_data       (ctx_commit_data),
      .ctx_shadow_cfg        (ctx_shadow_cfg),
      .ing_applied_valid     (ing_applied_valid),
      .ing_applied_slot      (ing_applied_slot),
      .mf_applied_valid      (mf_applied_valid),
      .mf_applied_slot       (mf_applied_slot),
      .itp_applied_valid     (itp_applied_valid),
      .itp_applied_slot      (itp_applied_slot),
      .ted_applied_valid     (ted_applied_valid),
      .ted_applied_slot      (ted_applied_slot),
      .cpr_applied_valid     (cpr_applied_valid),
      .cpr_applied_slot      (cpr_applied_slot),
      .dmp_applied_valid     (dmp_applied_valid),
      .dmp_applied_slot      (dmp_applied_slot),
      .ctx_fifo_applied_valid(ctx_fifo_applied_valid),
      .ctx_fifo_applied_slot (ctx_fifo_applied_slot),
      .ing_idle              (ing_idle),
      .ctx_pending           (ctx_pending),
      .ctx_mark_pending      (ctx_mark_pending),
      .ctx_direct_apply      (ctx_direct_apply),
      .ctx_align_hold        (ctx_align_hold),
      .ctx_carrier_idle      (ctx_carrier_idle)
  );

  pzl_ctx_stats #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_stats (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ing_gap_valid        (ing_gap_valid),
      .ing_gap_slot         (ing_gap_slot),
      .ing_slot_error       (ing_slot_error),
      .ctx_drop_valid       (ctx_drop_valid),
      .ctx_drop_slot        (ctx_drop_slot),
      .ted_lock             (ted_lock),
      .cpr_lock             (cpr_lock),
      .ing_active_enable    (ing_active_enable),
      .ctx_slot_errors_clear(ctx_slot_errors_clear),
      .ctx_gaps_clear       (ctx_gaps_clear),
      .ctx_drops_clear      (ctx_drops_clear),
      .ctx_clear_slot       (ctx_clear_slot),
      .ctx_irq_status_write (ctx_irq_status_write),
      .ctx_irq_enable_write (ctx_irq_enable_write),
      .ctx_irq_write_data   (ctx_irq_write_data),
      .ctx_slot_errors      (ctx_slot_errors),
      .ctx_gaps             (ctx_gaps),
      .ctx_drops            (ctx_drops),
      .ctx_irq_status       (ctx_irq_status),
      .ctx_irq_enable       (ctx_irq_enable),
      .irq                  (irq)
  );

  pzl_ctx_egress #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dmp_valid             (dmp_valid),
      .dmp_slot              (dmp_slot),
      .dmp_apply             (dmp_apply),
      .dmp_llr               (dmp_llr),
      .dmp_hard              (dmp_hard),
      .dmp_mod               (dmp_mod),
      .dmp_tlock             (dmp_tlock),
      .dmp_clock             (dmp_clock),
      .ctx_drop_valid        (ctx_drop_valid),
      .ctx_drop_slot         (ctx_drop_slot),
      .ctx_fifo_applied_valid(ctx_fifo_applied_valid),
      .ctx_fifo_applied_slot (ctx_fifo_applied_slot),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata)
  );

endmodule
