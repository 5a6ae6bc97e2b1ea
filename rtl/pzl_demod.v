module pzl_demod #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_axis_tvalid,
    output wire                            s_axis_tready,
    input  wire [                    23:0] s_axis_tdata,
    input  wire [$clog2(NUM_CARRIERS)-1:0] s_axis_tuser,
    input  wire                            psel,
    input  wire                            penable,
    input  wire                            pwrite,
    input  wire [                    15:0] paddr,
    input  wire [                    31:0] pwdata,
    input  wire [                     3:0] pstrb,
    input  wire [                     2:0] pprot,
    output wire [                    31:0] prdata,
    output wire                            pready,
    output wire                            pslverr,
    output wire                            m_axis_tvalid,
    input  wire                            m_axis_tready,
    output wire [                    63:0] m_axis_tdata,
    output wire                            irq
);

  `include "pzl_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam REG_W = 32;
  localparam SET_FLAT_W = PZL_SET_W * NUM_CARRIERS;
  localparam REG_FLAT_W = REG_W * NUM_CARRIERS;
  localparam DATA_FLAT_W = PZL_DATA_W * NUM_CARRIERS;
  localparam TPULL_FLAT_W = PZL_TPULL_W * NUM_CARRIERS;
  localparam RING_FLAT_W = PZL_RING_W * NUM_CARRIERS;
  localparam APSK_W = 48;
  localparam APSK_FLAT_W = APSK_W * NUM_CARRIERS;
  localparam LLR_BUS_W = PZL_LLR_W * PZL_NUM_LLR;
  localparam COEF_INDEX_W = 5;

  // build check
  generate
    if ((NUM_CARRIERS < PZL_MIN_CARRIERS) || ((NUM_CARRIERS & (NUM_CARRIERS - 1)) != 0)) begin : g_invalid_build
      $error("NUM_CARRIERS must be a power of two and at least 8");
      // the missing module stops tools that demote $error to a warning
      pzl_num_carriers_must_be_a_power_of_two_and_at_least_8 u_invalid_build ();
    end
  endgenerate

  // internal reset
  wire                    rst_n_sync;

  // ingress
  wire                    ing_tready;
  wire                    ing_valid;
  wire [      SLOT_W-1:0] ing_slot;
  wire                    ing_first;
  wire                    ing_apply;
  wire [  PZL_SCNT_W-1:0] ing_scnt;
  wire [    PZL_IQ_W-1:0] ing_i;
  wire [    PZL_IQ_W-1:0] ing_q;
  wire                    ing_gap_valid;
  wire [      SLOT_W-1:0] ing_gap_slot;
  wire                    ing_slot_error;
  wire                    ing_aligned;
  wire                    ing_resync_busy;
  wire                    ing_idle;
  wire                    ing_applied_valid;
  wire [      SLOT_W-1:0] ing_applied_slot;
  wire [NUM_CARRIERS-1:0] ing_active_enable;
  wire [ DATA_FLAT_W-1:0] ing_agc_gain;

  // matched filter
  wire [  PZL_COEF_W-1:0] mf_coef_rd_data;
  wire                    mf_pre_valid;
  wire [      SLOT_W-1:0] mf_pre_slot;
  wire                    mf_valid;
  wire [      SLOT_W-1:0] mf_slot;
  wire                    mf_first;
  wire [  PZL_SCNT_W-1:0] mf_scnt;
  wire [  PZL_DATA_W-1:0] mf_i;
  wire [  PZL_DATA_W-1:0] mf_q;
  wire                    mf_applied_valid;
  wire [      SLOT_W-1:0] mf_applied_slot;
  wire [  SET_FLAT_W-1:0] mf_active_set;

  // interpolator
  wire                    itp_pre_valid;
  wire [      SLOT_W-1:0] itp_pre_slot;
  wire                    itp_valid;
  wire [      SLOT_W-1:0] itp_slot;
  wire                    itp_first;
  wire                    itp_apply;
  wire                    itp_ontime;
  wire [  PZL_SCNT_W-1:0] itp_scnt;
  wire [  PZL_DATA_W-1:0] itp_i;
  wire [  PZL_DATA_W-1:0] itp_q;
  wire                    itp_mark_valid;
  wire [      SLOT_W-1:0] itp_mark_slot;
  wire [  PZL_SCNT_W-1:0] itp_mark_target;
  wire                    itp_applied_valid;
  wire [      SLOT_W-1:0] itp_applied_slot;

  // timing detector
  wire                    ted_corr_valid;
  wire [      SLOT_W-1:0] ted_corr_slot;
  wire [  PZL_STEP_W-1:0] ted_corr_value;
  wire [  PZL_SCNT_W-1:0] ted_corr_target;
  wire                    ted_pre_valid;
  wire [      SLOT_W-1:0] ted_pre_slot;
  wire                    ted_valid;
  wire [      SLOT_W-1:0] ted_slot;
  wire                    ted_first;
  wire                    ted_apply;
  wire [  PZL_DATA_W-1:0] ted_i;
  wire [  PZL_DATA_W-1:0] ted_q;
  wire                    ted_tlock;
  wire                    ted_applied_valid;
  wire [      SLOT_W-1:0] ted_applied_slot;
  wire [NUM_CARRIERS-1:0] ted_lock;

  // carrier loop
  wire                    cpr_pre_valid;
  wire [      SLOT_W-1:0] cpr_pre_slot;
  wire                    cpr_valid;
  wire [      SLOT_W-1:0] cpr_slot;
  wire                    cpr_first;
  wire                    cpr_apply;
  wire [  PZL_DATA_W-1:0] cpr_i;
  wire [  PZL_DATA_W-1:0] cpr_q;
  wire                    cpr_tlock;
  wire                    cpr_clock;
  wire                    cpr_applied_valid;
  wire [      SLOT_W-1:0] cpr_applied_slot;
  wire [NUM_CARRIERS-1:0] cpr_lock;
  wire [NUM_CARRIERS-1:0] cpr_acquiring;
  wire [  REG_FLAT_W-1:0] cpr_freq;

  // demapper
  wire                    dmp_valid;
  wire [      SLOT_W-1:0] dmp_slot;
  wire                    dmp_apply;
  wire [   LLR_BUS_W-1:0] dmp_llr;
  wire [PZL_BEAT_HARD_W-1:0] dmp_hard;
  wire [             1:0] dmp_mod;
  wire                    dmp_tlock;
  wire                    dmp_clock;
  wire                    dmp_applied_valid;
  wire [      SLOT_W-1:0] dmp_applied_slot;
  wire [ DATA_FLAT_W-1:0] dmp_esn0;

  // context, configuration and egress
  wire [  REG_FLAT_W-1:0] ctx_shadow_cfg;
  wire [  REG_FLAT_W-1:0] ctx_shadow_step;
  wire [  REG_FLAT_W-1:0] ctx_shadow_tloop;
  wire [TPULL_FLAT_W-1:0] ctx_shadow_tpull;
  wire [  REG_FLAT_W-1:0] ctx_shadow_cloop;
  wire [  REG_FLAT_W-1:0] ctx_shadow_cacq;
  wire [ APSK_FLAT_W-1:0] ctx_shadow_apsk;
  wire [ RING_FLAT_W-1:0] ctx_shadow_ring;
  wire [NUM_CARRIERS-1:0] ctx_direct_apply;
  wire [NUM_CARRIERS-1:0] ctx_pending;
  wire [NUM_CARRIERS-1:0] ctx_mark_pending;
  wire [       REG_W-1:0] ctx_agc;
  wire                    ctx_resync;
  wire                    ctx_align_hold;
  wire [       REG_W-1:0] ctx_tlock;
  wire [       REG_W-1:0] ctx_rho_min;
  wire [       REG_W-1:0] ctx_clock;
  wire [       REG_W-1:0] ctx_llr_scale;
  wire [       REG_W-1:0] ctx_est;
  wire                    ctx_coef_wr_valid;
  wire [   PZL_SET_W-1:0] ctx_coef_wr_set;
  wire [COEF_INDEX_W-1:0] ctx_coef_wr_index;
  wire [  PZL_COEF_W-1:0] ctx_coef_wr_data;
  wire [   PZL_SET_W-1:0] ctx_coef_rd_set;
  wire [COEF_INDEX_W-1:0] ctx_coef_rd_index;

  assign s_axis_tready = ing_tready;

  pzl_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  pzl_ingress #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .ing_tready       (ing_tready),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_agc          (ctx_agc),
      .ctx_resync       (ctx_resync),
      .ctx_align_hold   (ctx_align_hold),
      .itp_mark_valid   (itp_mark_valid),
      .itp_mark_slot    (itp_mark_slot),
      .itp_mark_target  (itp_mark_target),
      .ing_valid        (ing_valid),
      .ing_slot         (ing_slot),
      .ing_first        (ing_first),
      .ing_apply        (ing_apply),
      .ing_scnt         (ing_scnt),
      .ing_i            (ing_i),
      .ing_q            (ing_q),
      .ing_gap_valid    (ing_gap_valid),
      .ing_gap_slot     (ing_gap_slot),
      .ing_slot_error   (ing_slot_error),
      .ing_aligned      (ing_aligned),
      .ing_resync_busy  (ing_resync_busy),
      .ing_idle         (ing_idle),
      .ing_applied_valid(ing_applied_valid),
      .ing_applied_slot (ing_applied_slot),
      .ing_active_enable(ing_active_enable),
      .ing_agc_gain     (ing_agc_gain)
  );

  pzl_mf #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_mf (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ing_valid        (ing_valid),
      .ing_slot         (ing_slot),
      .ing_first        (ing_first),
      .ing_apply        (ing_apply),
      .ing_scnt         (ing_scnt),
      .ing_i            (ing_i),
      .ing_q            (ing_q),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_coef_wr_valid(ctx_coef_wr_valid),
      .ctx_coef_wr_set  (ctx_coef_wr_set),
      .ctx_coef_wr_index(ctx_coef_wr_index),
      .ctx_coef_wr_data (ctx_coef_wr_data),
      .ctx_coef_rd_set  (ctx_coef_rd_set),
      .ctx_coef_rd_index(ctx_coef_rd_index),
      .mf_coef_rd_data  (mf_coef_rd_data),
      .mf_pre_valid     (mf_pre_valid),
      .mf_pre_slot      (mf_pre_slot),
      .mf_valid         (mf_valid),
      .mf_slot          (mf_slot),
      .mf_first         (mf_first),
      .mf_scnt          (mf_scnt),
      .mf_i             (mf_i),
      .mf_q             (mf_q),
      .mf_applied_valid (mf_applied_valid),
      .mf_applied_slot  (mf_applied_slot),
      .mf_active_set    (mf_active_set)
  );

  pzl_interp #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_interp (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .mf_pre_valid     (mf_pre_valid),
      .mf_pre_slot      (mf_pre_slot),
      .mf_valid         (mf_valid),
      .mf_slot          (mf_slot),
      .mf_first         (mf_first),
      .mf_scnt          (mf_scnt),
      .mf_i             (mf_i),
      .mf_q             (mf_q),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_step  (ctx_shadow_step),
      .ctx_mark_pending (ctx_mark_pending),
      .ctx_direct_apply (ctx_direct_apply),
      .ted_corr_valid   (ted_corr_valid),
      .ted_corr_slot    (ted_corr_slot),
      .ted_corr_value   (ted_corr_value),
      .ted_corr_target  (ted_corr_target),
      .itp_pre_valid    (itp_pre_valid),
      .itp_pre_slot     (itp_pre_slot),
      .itp_valid        (itp_valid),
      .itp_slot         (itp_slot),
      .itp_first        (itp_first),
      .itp_apply        (itp_apply),
      .itp_ontime       (itp_ontime),
      .itp_scnt         (itp_scnt),
      .itp_i            (itp_i),
      .itp_q            (itp_q),
      .itp_mark_valid   (itp_mark_valid),
      .itp_mark_slot    (itp_mark_slot),
      .itp_mark_target  (itp_mark_target),
      .itp_applied_valid(itp_applied_valid),
      .itp_applied_slot (itp_applied_slot)
  );

  pzl_ted #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ted (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .itp_pre_valid    (itp_pre_valid),
      .itp_pre_slot     (itp_pre_slot),
      .itp_valid        (itp_valid),
      .itp_slot         (itp_slot),
      .itp_first        (itp_first),
      .itp_apply        (itp_apply),
      .itp_ontime       (itp_ontime),
      .itp_scnt         (itp_scnt),
      .itp_i            (itp_i),
      .itp_q            (itp_q),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_tloop (ctx_shadow_tloop),
      .ctx_shadow_tpull (ctx_shadow_tpull),
      .ctx_shadow_step  (ctx_shadow_step),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_tlock        (ctx_tlock),
      .ctx_rho_min      (ctx_rho_min),
      .ted_corr_valid   (ted_corr_valid),
      .ted_corr_slot    (ted_corr_slot),
      .ted_corr_value   (ted_corr_value),
      .ted_corr_target  (ted_corr_target),
      .ted_pre_valid    (ted_pre_valid),
      .ted_pre_slot     (ted_pre_slot),
      .ted_valid        (ted_valid),
      .ted_slot         (ted_slot),
      .ted_first        (ted_first),
      .ted_apply        (ted_apply),
      .ted_i            (ted_i),
      .ted_q            (ted_q),
      .ted_tlock        (ted_tlock),
      .ted_applied_valid(ted_applied_valid),
      .ted_applied_slot (ted_applied_slot),
      .ted_lock         (ted_lock)
  );

  pzl_cpr #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_cpr (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ted_pre_valid    (ted_pre_valid),
      .ted_pre_slot     (ted_pre_slot),
      .ted_valid        (ted_valid),
      .ted_slot         (ted_slot),
      .ted_first        (ted_first),
      .ted_apply        (ted_apply),
      .ted_i            (ted_i),
      .ted_q            (ted_q),
      .ted_tlock        (ted_tlock),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_cloop (ctx_shadow_cloop),
      .ctx_shadow_cacq  (ctx_shadow_cacq),
      .ctx_shadow_apsk  (ctx_shadow_apsk),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_clock        (ctx_clock),
      .cpr_pre_valid    (cpr_pre_valid),
      .cpr_pre_slot     (cpr_pre_slot),
      .cpr_valid        (cpr_valid),
      .cpr_slot         (cpr_slot),
      .cpr_first        (cpr_first),
      .cpr_apply        (cpr_apply),
      .cpr_i            (cpr_i),
      .cpr_q            (cpr_q),
      .cpr_tlock        (cpr_tlock),
      .cpr_clock        (cpr_clock),
      .cpr_applied_valid(cpr_applied_valid),
      .cpr_applied_slot (cpr_applied_slot),
      .cpr_lock         (cpr_lock),
      .cpr_acquiring    (cpr_acquiring),
      .cpr_freq         (cpr_freq)
  );

  pzl_demap #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_demap (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .cpr_pre_valid    (cpr_pre_valid),
      .cpr_pre_slot     (cpr_pre_slot),
      .cpr_valid        (cpr_valid),
      .cpr_slot         (cpr_slot),
      .cpr_first        (cpr_first),
      .cpr_apply        (cpr_apply),
      .cpr_i            (cpr_i),
      .cpr_q            (cpr_q),
      .cpr_tlock        (cpr_tlock),
      .cpr_clock        (cpr_clock),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_apsk  (ctx_shadow_apsk),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_llr_scale    (ctx_llr_scale),
      .ctx_est          (ctx_est),
      .dmp_valid        (dmp_valid),
      .dmp_slot         (dmp_slot),
      .dmp_apply        (dmp_apply),
      .dmp_llr          (dmp_llr),
      .dmp_hard         (dmp_hard),
      .dmp_mod          (dmp_mod),
      .dmp_tlock        (dmp_tlock),
      .dmp_clock        (dmp_clock),
      .dmp_applied_valid(dmp_applied_valid),
      .dmp_applied_slot (dmp_applied_slot),
      .dmp_esn0         (dmp_esn0)
  );

  pzl_ctx #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ctx (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .irq              (irq),
      .ing_gap_valid    (ing_gap_valid),
      .ing_gap_slot     (ing_gap_slot),
      .ing_slot_error   (ing_slot_error),
      .ing_aligned      (ing_aligned),
      .ing_resync_busy  (ing_resync_busy),
      .ing_idle         (ing_idle),
      .ing_applied_valid(ing_applied_valid),
      .ing_applied_slot (ing_applied_slot),
      .ing_active_enable(ing_active_enable),
      .ing_agc_gain     (ing_agc_gain),
      .mf_applied_valid (mf_applied_valid),
      .mf_applied_slot  (mf_applied_slot),
      .mf_active_set    (mf_active_set),
      .mf_coef_rd_data  (mf_coef_rd_data),
      .itp_applied_valid(itp_applied_valid),
      .itp_applied_slot (itp_applied_slot),
      .ted_applied_valid(ted_applied_valid),
      .ted_applied_slot (ted_applied_slot),
      .ted_lock         (ted_lock),
      .cpr_applied_valid(cpr_applied_valid),
      .cpr_applied_slot (cpr_applied_slot),
      .cpr_lock         (cpr_lock),
      .cpr_acquiring    (cpr_acquiring),
      .cpr_freq         (cpr_freq),
      .dmp_valid        (dmp_valid),
      .dmp_slot         (dmp_slot),
      .dmp_apply        (dmp_apply),
      .dmp_llr          (dmp_llr),
      .dmp_hard         (dmp_hard),
      .dmp_mod          (dmp_mod),
      .dmp_tlock        (dmp_tlock),
      .dmp_clock        (dmp_clock),
      .dmp_applied_valid(dmp_applied_valid),
      .dmp_applied_slot (dmp_applied_slot),
      .dmp_esn0         (dmp_esn0),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_shadow_step  (ctx_shadow_step),
      .ctx_shadow_tloop (ctx_shadow_tloop),
      .ctx_shadow_tpull (ctx_shadow_tpull),
      .ctx_shadow_cloop (ctx_shadow_cloop),
      .ctx_shadow_cacq  (ctx_shadow_cacq),
      .ctx_shadow_apsk  (ctx_shadow_apsk),
      .ctx_shadow_ring  (ctx_shadow_ring),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_pending      (ctx_pending),
      .ctx_mark_pending (ctx_mark_pending),
      .ctx_agc          (ctx_agc),
      .ctx_resync       (ctx_resync),
      .ctx_align_hold   (ctx_align_hold),
      .ctx_tlock        (ctx_tlock),
      .ctx_rho_min      (ctx_rho_min),
      .ctx_clock        (ctx_clock),
      .ctx_llr_scale    (ctx_llr_scale),
      .ctx_est          (ctx_est),
      .ctx_coef_wr_valid(ctx_coef_wr_valid),
      .ctx_coef_wr_set  (ctx_coef_wr_set),
      .ctx_coef_wr_index(ctx_coef_wr_index),
      .ctx_coef_wr_data (ctx_coef_wr_data),
      .ctx_coef_rd_set  (ctx_coef_rd_set),
      .ctx_coef_rd_index(ctx_coef_rd_index)
  );

endmodule
