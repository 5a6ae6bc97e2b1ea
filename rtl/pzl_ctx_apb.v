module pzl_ctx_apb #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // apb
    input  wire                        psel,
    input  wire                        penable,
    input  wire                        pwrite,
    // paddr[1:0] is not decoded
    // verilator lint_off UNUSEDSIGNAL
    input  wire [15:0]                 paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [31:0]                 pwdata,
    input  wire [3:0]                  pstrb,
    output reg  [31:0]                 prdata,
    output wire                        pready,
    output wire                        pslverr,

    // shadows and global registers
    output wire [32*NUM_CARRIERS-1:0]  ctx_shadow_cfg,
    output wire [32*NUM_CARRIERS-1:0]  ctx_shadow_step,
    output wire [32*NUM_CARRIERS-1:0]  ctx_shadow_tloop,
    output wire [24*NUM_CARRIERS-1:0]  ctx_shadow_tpull,
    output wire [32*NUM_CARRIERS-1:0]  ctx_shadow_cloop,
    output wire [32*NUM_CARRIERS-1:0]  ctx_shadow_cacq,
    output wire [11*NUM_CARRIERS-1:0]  ctx_shadow_ring,
    output wire [48*NUM_CARRIERS-1:0]  ctx_shadow_apsk,
    output reg  [31:0]                 ctx_agc,
    output reg  [31:0]                 ctx_llr_scale,
    output reg  [31:0]                 ctx_tlock,
    output reg  [31:0]                 ctx_clock,
    output reg  [31:0]                 ctx_rho_min,
    output reg  [31:0]                 ctx_est,
    output reg                         ctx_resync,

    // ring-ratio unit
    output wire                        ctx_ring_request,
    output wire [10:0]                 ctx_ring_gamma,
    input  wire                        ctx_ring_done,
    input  wire [47:0]                 ctx_ring_apsk,

    // coefficient memory
    output wire                        ctx_coef_wr_valid,
    output wire [2:0]                  ctx_coef_wr_set,
    output wire [4:0]                  ctx_coef_wr_index,
    output wire [15:0]                 ctx_coef_wr_data,
    output wire [2:0]                  ctx_coef_rd_set,
    output wire [4:0]                  ctx_coef_rd_index,
    input  wire [15:0]                 mf_coef_rd_data,
    input  wire [3*NUM_CARRIERS-1:0]   mf_active_set,

    // commit
    input  wire [NUM_CARRIERS-1:0]     ctx_pending,
    input  wire [NUM_CARRIERS-1:0]     ctx_carrier_idle,
    output wire                        ctx_commit_write,
    output wire [NUM_CARRIERS-1:0]     ctx_commit_data,

    // statistics
    input  wire [15:0]                 ctx_slot_errors,
    input  wire [16*NUM_CARRIERS-1:0]  ctx_gaps,
    input  wire [16*NUM_CARRIERS-1:0]  ctx_drops,
    input  wire [4:0]                  ctx_irq_status,
    input  wire [4:0]                  ctx_irq_enable,
    output wire                        ctx_slot_errors_clear,
    output wire                        ctx_gaps_clear,
    output wire                        ctx_drops_clear,
    output wire [$clog2(NUM_CARRIERS)-1:0] ctx_clear_slot,
    output wire                        ctx_irq_status_write,
    output wire                        ctx_irq_enable_write,
    output wire [4:0]                  ctx_irq_write_data,

    // status readback
    input  wire                        ing_aligned,
    input  wire                        ing_resync_busy,
    input  wire [NUM_CARRIERS-1:0]     ing_active_enable,
    input  wire [16*NUM_CARRIERS-1:0]  ing_agc_gain,
    input  wire [NUM_CARRIERS-1:0]     ted_lock,
    input  wire [NUM_CARRIERS-1:0]     cpr_lock,
    input  wire [NUM_CARRIERS-1:0]     cpr_acquiring,
    input  wire [32*NUM_CARRIERS-1:0]  cpr_freq,
    input  wire [16*NUM_CARRIERS-1:0]  dmp_esn0
);

  `include "pzl_defs.vh"
  `include "pzl_unit_defaults.vh"
  `include "pzl_ctx_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam [31:0] BUILD_VALUE = NUM_CARRIERS;
  localparam [31:0] CARRIER_COUNT = NUM_CARRIERS;

  integer carrier;

  // access phase
  wire        access;
  wire        write_access;
  wire [15:0] word_address;

  assign access       = psel && penable && pready;
  assign write_access = access && pwrite;
  assign word_address = {paddr[15:2], 2'b00};

  // global decode
  wire is_global;
  wire is_id;
  wire is_build;
  wire is_ctrl;
  wire is_commit;
  wire is_irq_status;
  wire is_irq_enable;
  wire is_slot_errors;
  wire is_status;
  wire is_agc;
  wire is_llr_scale;
  wire is_tlock;
  wire is_clock;
  wire is_rho_min;
  wire is_est;

  assign is_global      = word_address < PZL_CTX_GLOBAL_END;
  assign is_id          = word_address == PZL_REG_ID;
  assign is_build       = word_address == PZL_REG_BUILD;
  assign is_ctrl        = word_address == PZL_REG_CTRL;
  assign is_commit      = word_address == PZL_REG_COMMIT;
  assign is_irq_status  = word_address == PZL_REG_IRQ_STATUS;
  assign is_irq_enable  = word_address == PZL_REG_IRQ_ENABLE;
  assign is_slot_errors = word_address == PZL_REG_SLOT_ERRORS;
  assign is_status      = word_address == PZL_REG_STATUS;
  assign is_agc         = word_address == PZL_REG_AGC;
  assign is_llr_scale   = word_address == PZL_REG_LLR_SCALE;
  assign is_tlock       = word_address == PZL_REG_TLOCK;
  assign is_clock       = word_address == PZL_REG_CLOCK;
  assign is_rho_min     = word_address == PZL_REG_RHO_MIN;
  assign is_est         = word_address == PZL_REG_EST;

  // carrier block decode
  wire [PZL_CTX_CARRIER_IDX_W-1:0] carrier_index;
  wire                             is_carrier_region;
  wire                             is_carrier;
  wire [SLOT_W-1:0]                carrier_slot;
  wire [5:0]                       carrier_offset;
  wire                             is_cfg;
  wire                             is_step;
  wire                             is_tloop;
  wire                             is_tpull;
  wire                             is_cloop;
  wire                             is_cacq;
  wire                             is_ring;
  wire                             is_cstatus;
  wire                             is_esn0;
  wire                             is_freq;
  wire                             is_gaps;
  wire                             is_drops;
  wire                             is_agc_gain;
  wire                             is_shadow;
  wire                             is_carrier_mapped;

  assign is_carrier_region = (word_address >= PZL_CARRIER_BASE) && (word_address < PZL_COEF_BASE);
  assign carrier_index     = word_address[11:6] - PZL_CTX_CARRIER_FIRST;
  assign is_carrier        = is_carrier_region && ({{(32-PZL_CTX_CARRIER_IDX_W){1'b0}}, carrier_index} < CARRIER_COUNT);
  assign carrier_slot      = carrier_index[SLOT_W-1:0];
  assign carrier_offset    = word_address[5:0];

  assign is_cfg      = carrier_offset == PZL_CREG_CFG;
  assign is_step     = carrier_offset == PZL_CREG_STEP;
  assign is_tloop    = carrier_offset == PZL_CREG_TLOOP;
  assign is_tpull    = carrier_offset == PZL_CREG_TPULL;
  assign is_cloop    = carrier_offset == PZL_CREG_CLOOP;
  assign is_cacq     = carrier_offset == PZL_CREG_CACQ;
  assign is_ring     = carrier_offset == PZL_CREG_RING;
  assign is_cstatus  = carrier_offset == PZL_CREG_STATUS;
  assign is_esn0     = carrier_offset == PZL_CREG_ESN0;
  assign is_freq     = carrier_offset == PZL_CREG_FREQ;
  assign is_gaps     = carrier_offset == PZL_CREG_GAPS;
  assign is_drops    = carrier_offset == PZL_CREG_DROPS;
  assign is_agc_gain = carrier_offset == PZL_CREG_AGC_GAIN;

  assign is_shadow = is_cfg || is_step || is_tloop || is_tpull || is_cloop || is_cacq || is_ring;
  assign is_carrier_mapped = is_carrier && (is_shadow || is_cstatus || is_esn0 || is_freq
                                            || is_gaps || is_drops || is_agc_gain);

  // coefficient decode
  wire                            is_coef_region;
  wire                            is_coef;
  wire [PZL_SET_W-1:0]            coef_set;
  wire [PZL_CTX_COEF_INDEX_W-1:0] coef_index;

  assign is_coef_region = (word_address >= PZL_COEF_BASE) && (word_address < PZL_CTX_COEF_END);
  assign coef_set       = word_address[9:7];
  assign coef_index     = word_address[6:2];
  assign is_coef        = is_coef_region && (coef_index <= PZL_CTX_COEF_LAST);

  // sets in use
  reg [PZL_NUM_SETS-1:0] set_in_use;
  reg [PZL_SET_W-1:0]    shadow_set;
  reg [PZL_SET_W-1:0]    active_set;
  reg                    carrier_busy;

  always @(*) begin
    set_in_use = {PZL_NUM_SETS{1'b0}};
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin
      shadow_set   = ctx_shadow_cfg[32*carrier+PZL_CFG_SET_LSB +: PZL_SET_W];
      active_set   = mf_active_set[PZL_SET_W*carrier +: PZL_SET_W];
      carrier_busy = ctx_shadow_cfg[32*carrier+PZL_CFG_ENABLE_BIT] || ing_active_enable[carrier]
                     || !ctx_carrier_idle[carrier];
      if (carrier_busy) begin
        set_in_use[shadow_set] = 1'b1;
        set_in_use[active_set] = 1'b1;
      end
    end
  end

  // error checks
  wire mapped;
  wire is_read_only;
  wire partial_strobe;
  wire shadow_locked;
  wire coef_locked;
  wire error;
  wire write_ok;

  assign mapped         = is_global || is_carrier_mapped || is_coef;
  assign is_read_only   = (is_global && (is_id || is_build || is_status))
                          || (is_carrier && (is_cstatus || is_esn0 || is_freq || is_agc_gain));
  assign partial_strobe = pstrb != PZL_CTX_FULL_STRB;
  assign shadow_locked  = is_carrier && is_shadow && ctx_pending[carrier_slot];
  assign coef_locked    = is_coef && set_in_use[coef_set];

  assign error    = !mapped || (pwrite && (partial_strobe || is_read_only || shadow_locked || coef_locked));
  assign pslverr  = access && error;
  assign write_ok = write_access && !error;

  // ring-ratio stall, for accepted RING writes only
  assign ctx_ring_request = psel && penable && pwrite && is_carrier && is_ring && !error;
  assign ctx_ring_gamma   = pwdata[PZL_RING_W-1:0];
  assign pready           = rst_n && !(ctx_ring_request && !ctx_ring_done);

  // write strobes
  wire global_write;
  wire carrier_write;

  assign global_write  = write_ok && is_global;
  assign carrier_write = write_ok && is_carrier;

  assign ctx_commit_write      = global_write && is_commit;
  assign ctx_commit_data       = pwdata[NUM_CARRIERS-1:0];
  assign ctx_irq_status_write  = global_write && is_irq_status;
  assign ctx_irq_enable_write  = global_write && is_irq_enable;
  assign ctx_irq_write_data    = pwdata[PZL_IRQ_W-1:0];
  assign ctx_slot_errors_clear = global_write && is_slot_errors;
  assign ctx_gaps_clear        = carrier_write && is_gaps;
  assign ctx_drops_clear       = carrier_write && is_drops;
  assign ctx_clear_slot        = carrier_slot;

  // coefficient port
  assign ctx_coef_wr_valid = write_ok && is_coef;
  assign ctx_coef_wr_set   = coef_set;
  assign ctx_coef_wr_index = coef_index;
  assign ctx_coef_wr_data  = pwdata[PZL_COEF_W-1:0];
  assign ctx_coef_rd_set   = coef_set;
  assign ctx_coef_rd_index = coef_index;

  // global registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_agc       <= PZL_AGC_RESET;
      ctx_llr_scale <= PZL_LLR_SCALE_RESET;
      ctx_tlock     <= PZL_TLOCK_RESET;
      ctx_clock     <= PZL_CLOCK_RESET;
      ctx_rho_min   <= PZL_RHO_MIN_RESET;
      ctx_est       <= PZL_EST_RESET;
      ctx_resync    <= 1'b0;
    end else begin
      ctx_resync <= global_write && is_ctrl && pwdata[PZL_CTRL_RESYNC_BIT];
      if (global_write && is_agc) begin
        ctx_agc <= pwdata & PZL_AGC_MASK;
      end
      if (global_write && is_llr_scale) begin
        ctx_llr_scale <= pwdata & PZL_CTX_LLR_SCALE_MASK;
      end
      if (global_write && is_tlock) begin
        ctx_tlock <= pwdata & PZL_LOCK_MASK;
      end
      if (global_write && is_clock) begin
        ctx_clock <= pwdata & PZL_LOCK_MASK;
      end
      if (global_write && is_rho_min) begin
        ctx_rho_min <= pwdata & PZL_CTX_RHO_MIN_MASK;
      end
      if (global_write && is_est) begin
        ctx_est <= pwdata & PZL_EST_MASK;
      end
    end
  end

  // shadow registers, one gated row per field so that no bit needs a hold multiplexer
  localparam NUM_FIELDS = 7;
  localparam FIELD_CFG = 0;
  localparam FIELD_STEP = 1;
  localparam FIELD_TLOOP = 2;
  localparam FIELD_TPULL = 3;
  localparam FIELD_CLOOP = 4;
  localparam FIELD_CACQ = 5;
  localparam FIELD_RING = 6;

  wire [NUM_FIELDS-1:0] field_select;

  assign field_select[FIELD_CFG]   = is_cfg;
  assign field_select[FIELD_STEP]  = is_step;
  assign field_select[FIELD_TLOOP] = is_tloop;
  assign field_select[FIELD_TPULL] = is_tpull;
  assign field_select[FIELD_CLOOP] = is_cloop;
  assign field_select[FIELD_CACQ]  = is_cacq;
  assign field_select[FIELD_RING]  = is_ring;

  genvar c;
  genvar field;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_shadow
      wire                      carrier_selected;
      wire [NUM_FIELDS-1:0]     field_clk;
      reg  [31:0]               cfg_q;
      reg  [31:0]               step_q;
      reg  [31:0]               tloop_q;
      reg  [PZL_TPULL_W-1:0]    tpull_q;
      reg  [31:0]               cloop_q;
      reg  [31:0]               cacq_q;
      reg  [PZL_RING_W-1:0]     ring_q;
      reg  [PZL_CTX_APSK_W-1:0] apsk_q;

      assign carrier_selected = carrier_write && (carrier_slot == c);

      // open while rst_n is low, since a simulator resets a gated row only on an edge
      for (field = 0; field < NUM_FIELDS; field = field + 1) begin : g_field_gate
        pzl_clock_gate u_gate (
            .clk        (clk),
            .enable     ((carrier_selected && field_select[field]) || !rst_n),
            .test_enable(1'b0),
            .gated_clk  (field_clk[field])
        );
      end

      always @(posedge field_clk[FIELD_CFG] or negedge rst_n) begin
        if (!rst_n) begin
          cfg_q <= PZL_CFG_RESET;
        end else begin
          cfg_q <= pwdata & PZL_CFG_MASK;
        end
      end

      always @(posedge field_clk[FIELD_STEP] or negedge rst_n) begin
        if (!rst_n) begin
          step_q <= PZL_STEP_RESET;
        end else begin
          step_q <= pwdata;
        end
      end

      always @(posedge field_clk[FIELD_TLOOP] or negedge rst_n) begin
        if (!rst_n) begin
          tloop_q <= PZL_TLOOP_RESET;
        end else begin
          tloop_q <= pwdata & PZL_TLOOP_MASK;
        end
      end

      always @(posedge field_clk[FIELD_TPULL] or negedge rst_n) begin
        if (!rst_n) begin
          tpull_q <= PZL_TPULL_RESET[PZL_TPULL_W-1:0];
        end else begin
          tpull_q <= pwdata[PZL_TPULL_W-1:0];
        end
      end

      always @(posedge field_clk[FIELD_CLOOP] or negedge rst_n) begin
        if (!rst_n) begin
          cloop_q <= PZL_CLOOP_RESET;
        end else begin
          cloop_q <= pwdata & PZL_GAIN_MASK;
        end
      end

      always @(posedge field_clk[FIELD_CACQ] or negedge rst_n) begin
        if (!rst_n) begin
          cacq_q <= PZL_CACQ_RESET;
        end else begin
          cacq_q <= pwdata & PZL_CACQ_MASK;
        end
      end

      always @(posedge field_clk[FIELD_RING] or negedge rst_n) begin
        if (!rst_n) begin
          ring_q <= PZL_RING_RESET[PZL_RING_W-1:0];
          apsk_q <= PZL_CTX_APSK_RESET;
        end else begin
          ring_q <= pwdata[PZL_RING_W-1:0];
          apsk_q <= ctx_ring_apsk;
        end
      end

      assign ctx_shadow_cfg[32*c +: 32]   = cfg_q;
      assign ctx_shadow_step[32*c +: 32]  = step_q;
      assign ctx_shadow_tloop[32*c +: 32] = tloop_q;
      assign ctx_shadow_tpull[24*c +: 24] = tpull_q;
      assign ctx_shadow_cloop[32*c +: 32] = cloop_q;
      assign ctx_shadow_cacq[32*c +: 32]  = cacq_q;
      assign ctx_shadow_ring[11*c +: 11]  = ring_q;
      assign ctx_shadow_apsk[48*c +: 48]  = apsk_q;
    end
  endgenerate

  // read mux
  reg [31:0] global_data;
  reg [31:0] carrier_data;
  reg [31:0] coef_data;
  reg [31:0] read_data;

  always @(*) begin
    global_data = 32'd0;
    case (word_address)
      PZL_REG_ID:          global_data = PZL_ID_VALUE;
      PZL_REG_BUILD:       global_data[PZL_CTX_BUILD_W-1:0] = BUILD_VALUE[PZL_CTX_BUILD_W-1:0];
      PZL_REG_COMMIT:      global_data[NUM_CARRIERS-1:0] = ctx_pending;
      PZL_REG_IRQ_STATUS:  global_data[PZL_IRQ_W-1:0] = ctx_irq_status;
      PZL_REG_IRQ_ENABLE:  global_data[PZL_IRQ_W-1:0] = ctx_irq_enable;
      PZL_REG_SLOT_ERRORS: global_data[PZL_CNT_W-1:0] = ctx_slot_errors;
      PZL_REG_STATUS: begin
        global_data[PZL_STATUS_ALIGNED_BIT] = ing_aligned;
        global_data[PZL_STATUS_RESYNC_BIT]  = ing_resync_busy || ctx_resync;
      end
      PZL_REG_AGC:         global_data = ctx_agc;
      PZL_REG_LLR_SCALE:   global_data = ctx_llr_scale;
      PZL_REG_TLOCK:       global_data = ctx_tlock;
      PZL_REG_CLOCK:       global_data = ctx_clock;
      PZL_REG_RHO_MIN:     global_data = ctx_rho_min;
      PZL_REG_EST:         global_data = ctx_est;
      default:             global_data = 32'd0;
    endcase
  end

  always @(*) begin
    carrier_data = 32'd0;
    case (carrier_offset)
      PZL_CREG_CFG:      carrier_data = ctx_shadow_cfg[32*carrier_slot +: 32];
      PZL_CREG_STEP:     carrier_data = ctx_shadow_step[32*carrier_slot +: 32];
      PZL_CREG_TLOOP:    carrier_data = ctx_shadow_tloop[32*carrier_slot +: 32];
      PZL_CREG_TPULL:    carrier_data[PZL_TPULL_W-1:0] = ctx_shadow_tpull[24*carrier_slot +: 24];
      PZL_CREG_CLOOP:    carrier_data = ctx_shadow_cloop[32*carrier_slot +: 32];
      PZL_CREG_CACQ:     carrier_data = ctx_shadow_cacq[32*carrier_slot +: 32];
      PZL_CREG_RING:     carrier_data[PZL_RING_W-1:0] = ctx_shadow_ring[11*carrier_slot +: 11];
      PZL_CREG_STATUS: begin
        carrier_data[PZL_CSTATUS_TLOCK_BIT]     = ted_lock[carrier_slot];
        carrier_data[PZL_CSTATUS_CLOCK_BIT]     = cpr_lock[carrier_slot];
        carrier_data[PZL_CSTATUS_ENABLED_BIT]   = ing_active_enable[carrier_slot];
        carrier_data[PZL_CSTATUS_ACQUIRING_BIT] = cpr_acquiring[carrier_slot];
      end
      PZL_CREG_ESN0:     carrier_data[PZL_CTX_ESN0_W-1:0] = dmp_esn0[16*carrier_slot +: 16];
      PZL_CREG_FREQ:     carrier_data = cpr_freq[32*carrier_slot +: 32];
      PZL_CREG_GAPS:     carrier_data[PZL_CNT_W-1:0] = ctx_gaps[16*carrier_slot +: 16];
      PZL_CREG_DROPS:    carrier_data[PZL_CNT_W-1:0] = ctx_drops[16*carrier_slot +: 16];
      PZL_CREG_AGC_GAIN: carrier_data[PZL_CTX_AGC_GAIN_W-1:0] = ing_agc_gain[16*carrier_slot +: 16];
      default:           carrier_data = 32'd0;
    endcase
  end

  always @(*) begin
    coef_data = {{(32-PZL_COEF_W){mf_coef_rd_data[PZL_COEF_W-1]}}, mf_coef_rd_data};
  end

  always @(*) begin
    read_data = 32'd0;
    if (is_global) begin
      read_data = global_data;
    end else if (is_carrier) begin
      read_data = carrier_data;
    end else if (is_coef) begin
      read_data = coef_data;
    end
    prdata = (access && !pwrite && !error) ? read_data : 32'd0;
  end

endmodule
