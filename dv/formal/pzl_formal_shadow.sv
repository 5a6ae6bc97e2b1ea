module pzl_formal_shadow (
    input wire        bus_select,
    input wire        bus_enable,
    input wire        bus_write,
    input wire [15:0] bus_addr,
    input wire [31:0] bus_data,
    input wire [ 3:0] bus_strb,
    input wire [ 7:0] pending_in,
    input wire        ring_done_in,
    input wire [47:0] ring_apsk_in
);

  `include "pzl_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SHADOW_W = 32 + 32 + 32 + 24 + 32 + 32 + 11 + 48;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // inputs registered so that they change at clock edges only
  reg                    psel;
  reg                    penable;
  reg                    pwrite;
  reg [            15:0] paddr;
  reg [            31:0] pwdata;
  reg [             3:0] pstrb;
  reg [NUM_CARRIERS-1:0] ctx_pending;
  reg                    ctx_ring_done;
  reg [            47:0] ctx_ring_apsk;

  always @(posedge clk) begin
    psel          <= bus_select;
    penable       <= bus_enable;
    pwrite        <= bus_write;
    paddr         <= bus_addr;
    pwdata        <= bus_data;
    pstrb         <= bus_strb;
    ctx_pending   <= pending_in;
    ctx_ring_done <= ring_done_in;
    ctx_ring_apsk <= ring_apsk_in;
  end

  wire [32*NUM_CARRIERS-1:0] shadow_cfg;
  wire [32*NUM_CARRIERS-1:0] shadow_step;
  wire [32*NUM_CARRIERS-1:0] shadow_tloop;
  wire [24*NUM_CARRIERS-1:0] shadow_tpull;
  wire [32*NUM_CARRIERS-1:0] shadow_cloop;
  wire [32*NUM_CARRIERS-1:0] shadow_cacq;
  wire [11*NUM_CARRIERS-1:0] shadow_ring;
  wire [48*NUM_CARRIERS-1:0] shadow_apsk;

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
      .prdata               (),
      .pready               (),
      .pslverr              (),
      .ctx_shadow_cfg       (shadow_cfg),
      .ctx_shadow_step      (shadow_step),
      .ctx_shadow_tloop     (shadow_tloop),
      .ctx_shadow_tpull     (shadow_tpull),
      .ctx_shadow_cloop     (shadow_cloop),
      .ctx_shadow_cacq      (shadow_cacq),
      .ctx_shadow_ring      (shadow_ring),
      .ctx_shadow_apsk      (shadow_apsk),
      .ctx_agc              (),
      .ctx_llr_scale        (),
      .ctx_tlock            (),
      .ctx_clock            (),
      .ctx_rho_min          (),
      .ctx_est              (),
      .ctx_resync           (),
      .ctx_ring_request     (),
      .ctx_ring_gamma       (),
      .ctx_ring_done        (ctx_ring_done),
      .ctx_ring_apsk        (ctx_ring_apsk),
      .ctx_coef_wr_valid    (),
      .ctx_coef_wr_set      (),
      .ctx_coef_wr_index    (),
      .ctx_coef_wr_data     (),
      .ctx_coef_rd_set      (),
      .ctx_coef_rd_index    (),
      .mf_coef_rd_data      (16'd0),
      .mf_active_set        ({3 * NUM_CARRIERS{1'b0}}),
      .ctx_pending          (ctx_pending),
      .ctx_carrier_idle     ({NUM_CARRIERS{1'b1}}),
      .ctx_commit_write     (),
      .ctx_commit_data      (),
      .ctx_slot_errors      (16'd0),
      .ctx_gaps             ({16 * NUM_CARRIERS{1'b0}}),
      .ctx_drops            ({16 * NUM_CARRIERS{1'b0}}),
      .ctx_irq_status       (5'd0),
      .ctx_irq_enable       (5'd0),
      .ctx_slot_errors_clear(),
      .ctx_gaps_clear       (),
      .ctx_drops_clear      (),
      .ctx_clear_slot       (),
      .ctx_irq_status_write (),
      .ctx_irq_enable_write (),
      .ctx_irq_write_data   (),
      .ing_aligned          (1'b0),
      .ing_resync_busy      (1'b0),
      .ing_active_enable    ({NUM_CARRIERS{1'b0}}),
      .ing_agc_gain         ({16 * NUM_CARRIERS{1'b0}}),
      .ted_lock             ({NUM_CARRIERS{1'b0}}),
      .cpr_lock             ({NUM_CARRIERS{1'b0}}),
      .cpr_acquiring        ({NUM_CARRIERS{1'b0}}),
      .cpr_freq             ({32 * NUM_CARRIERS{1'b0}}),
      .dmp_esn0             ({16 * NUM_CARRIERS{1'b0}})
  );

  // every shadow field of a carrier, sampled at each rising edge with the pending bit
  reg                    sampled = 1'b0;
  reg [NUM_CARRIERS-1:0] last_pending;
  reg [    SHADOW_W-1:0] last_shadow  [NUM_CARRIERS];

  wire [SHADOW_W-1:0] shadow[NUM_CARRIERS];

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    assign shadow[c] = {
      shadow_cfg[32*c+:32], shadow_step[32*c+:32], shadow_tloop[32*c+:32], shadow_tpull[24*c+:24],
      shadow_cloop[32*c+:32], shadow_cacq[32*c+:32], shadow_ring[11*c+:11], shadow_apsk[48*c+:48]
    };

    always @(posedge clk) last_shadow[c] <= shadow[c];

    always @* begin
      if (checking && sampled && last_pending[c]) pzl_formal_shadow_lock: assert (shadow[c] == last_shadow[c]);
    end
  end

  always @(posedge clk) begin
    sampled      <= rst_n;
    last_pending <= ctx_pending;
  end

`ifdef COVER
  always @* begin
    if (checking && sampled) begin
      pzl_formal_cover_shadow_write: cover (!last_pending[0] && shadow[0] != last_shadow[0]);
      pzl_formal_cover_locked_write: cover (ctx_pending[0] && psel && penable && pwrite && pstrb == 4'hF
                                            && paddr == PZL_CARRIER_BASE + PZL_CREG_CFG);
    end
  end
`endif

endmodule
