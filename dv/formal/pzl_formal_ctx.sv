module pzl_formal_ctx (
    input wire        apb_request,
    input wire        apb_write,
    input wire [15:0] apb_addr,
    input wire [31:0] apb_data,
    input wire [ 3:0] apb_strb,
    input wire        sink_ready,
    input wire        token_valid,
    input wire [ 2:0] token_slot,
    input wire        token_apply,
    input wire [31:0] token_data,
    input wire [ 5:0] report_valid,
    input wire [17:0] report_slot,
    input wire        gap_valid,
    input wire [ 2:0] gap_slot,
    input wire        slot_error,
    input wire        sample_idle,
    input wire [ 7:0] active_enable,
    input wire        track_carrier_in,
    input wire        track_pick,
    input wire        backpressure_in
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam LIVE = 2;
  localparam NUM_REPORTS = 6;
  localparam [15:0] COMMIT_ADDR = PZL_REG_COMMIT;
  localparam [15:0] COUNT_MAX = 16'hFFFF;
  localparam HELD_AW = $clog2(PZL_FIFO_DEPTH + PZL_CTX_QUEUE_DEPTH + 1);
  localparam HELD_SLOTS = 1 << HELD_AW;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  // reset in the first cycle only
  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // chosen once
  reg  started = 1'b0;
  reg  track_carrier_q;
  reg  backpressure_q;
  wire track_carrier = started ? track_carrier_q : track_carrier_in;
  wire backpressure = started ? backpressure_q : backpressure_in;

  always @(posedge clk) begin
    started         <= 1'b1;
    track_carrier_q <= track_carrier;
    backpressure_q  <= backpressure;
  end

  // unit inputs, registered so that they change at clock edges only
  reg                    m_axis_tready;
  reg                    dmp_valid;
  reg [      SLOT_W-1:0] dmp_slot;
  reg                    dmp_apply;
  reg [            31:0] dmp_data;
  reg                    dmp_pick;
  reg [ NUM_REPORTS-1:0] applied_valid;
  reg [3*NUM_REPORTS-1:0] applied_slot;
  reg                    ing_gap_valid;
  reg [      SLOT_W-1:0] ing_gap_slot;
  reg                    ing_slot_error;
  reg                    ing_idle;
  reg [NUM_CARRIERS-1:0] ing_active_enable;

  always @(posedge clk) begin
    m_axis_tready     <= sink_ready || !backpressure;
    dmp_valid         <= token_valid;
    dmp_slot          <= token_slot;
    dmp_apply         <= token_apply;
    dmp_data          <= token_data;
    dmp_pick          <= track_pick;
    applied_valid     <= report_valid;
    applied_slot      <= report_slot;
    ing_gap_valid     <= gap_valid;
    ing_gap_slot      <= gap_slot;
    ing_slot_error    <= slot_error;
    ing_idle          <= sample_idle;
    ing_active_enable <= active_enable;
  end

  wire        psel;
  wire        penable;
  wire        pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [ 3:0] pstrb;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;

  pzl_formal_apb u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (apb_request),
      .request_write(apb_write),
      .request_addr (apb_addr),
      .request_data (apb_data),
      .request_strb (apb_strb),
      .pready       (pready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb)
  );

  wire                       m_axis_tvalid;
  wire [               63:0] m_axis_tdata;
  wire                       irq;

  pzl_ctx #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ctx (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (3'd0),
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
      .ing_aligned      (!ing_idle),
      .ing_resync_busy  (1'b0),
      .ing_idle         (ing_idle),
      .ing_applied_valid(applied_valid[0]),
      .ing_applied_slot (applied_slot[0+:SLOT_W]),
      .ing_active_enable(ing_active_enable),
      .ing_agc_gain     ({16 * NUM_CARRIERS{1'b0}}),
      .mf_applied_valid (applied_valid[1]),
      .mf_applied_slot  (applied_slot[3+:SLOT_W]),
      .mf_active_set    ({3 * NUM_CARRIERS{1'b0}}),
      .mf_coef_rd_data  (16'd0),
      .itp_applied_valid(applied_valid[2]),
      .itp_applied_slot (applied_slot[6+:SLOT_W]),
      .ted_applied_valid(applied_valid[3]),
      .ted_applied_slot (applied_slot[9+:SLOT_W]),
      .ted_lock         ({NUM_CARRIERS{1'b0}}),
      .cpr_applied_valid(applied_valid[4]),
      .cpr_applied_slot (applied_slot[12+:SLOT_W]),
      .cpr_lock         ({NUM_CARRIERS{1'b0}}),
      .cpr_acquiring    ({NUM_CARRIERS{1'b0}}),
      .cpr_freq         ({32 * NUM_CARRIERS{1'b0}}),
      .dmp_valid        (dmp_valid),
      .dmp_slot         (dmp_slot),
      .dmp_apply        (dmp_apply),
      .dmp_llr          (dmp_data[23:0]),
      .dmp_hard         (dmp_data[27:24]),
      .dmp_mod          (dmp_data[29:28]),
      .dmp_tlock        (dmp_data[30]),
      .dmp_clock        (dmp_data[31]),
      .dmp_applied_valid(applied_valid[5]),
      .dmp_applied_slot (applied_slot[15+:SLOT_W]),
      .dmp_esn0         ({16 * NUM_CARRIERS{1'b0}}),
      .ctx_shadow_cfg   (),
      .ctx_shadow_step  (),
      .ctx_shadow_tloop (),
      .ctx_shadow_tpull (),
      .ctx_shadow_cloop (),
      .ctx_shadow_cacq  (),
      .ctx_shadow_ring  (),
      .ctx_shadow_apsk  (),
      .ctx_pending      (),
      .ctx_mark_pending (),
      .ctx_direct_apply (),
      .ctx_align_hold   (),
      .ctx_resync       (),
      .ctx_agc          (),
      .ctx_llr_scale    (),
      .ctx_tlock        (),
      .ctx_clock        (),
      .ctx_rho_min      (),
      .ctx_est          (),
      .ctx_coef_wr_valid(),
      .ctx_coef_wr_set  (),
      .ctx_coef_wr_index(),
      .ctx_coef_wr_data (),
      .ctx_coef_rd_set  (),
      .ctx_coef_rd_index()
  );

  // apb decode
  wire        access = psel && penable && pready;
  wire        carrier_space = paddr >= PZL_CARRIER_BASE && paddr < 16'h1000;
  wire [ 5:0] carrier_index = 6'((paddr - PZL_CARRIER_BASE) >> 6);
  wire [ 5:0] carrier_offset = {paddr[5:2], 2'b00};

  // beat fields
  wire [SLOT_W-1:0] beat_carrier = m_axis_tdata[PZL_BEAT_CARRIER_LSB+:SLOT_W];
  wire [      15:0] beat_seq = m_axis_tdata[PZL_BEAT_SEQ_LSB+:PZL_SEQ_W];
  wire              beat_drop = m_axis_tdata[PZL_BEAT_DROP_BIT];
  wire              beat = m_axis_tvalid && m_axis_tready;

  // drop reports of the egress
  wire              drop_valid = u_ctx.ctx_drop_valid;
  wire [SLOT_W-1:0] drop_slot = u_ctx.ctx_drop_slot;

  // the previous symbol token, now at the fifo write
  reg              last_valid = 1'b0;
  reg [SLOT_W-1:0] last_slot;
  reg              last_tracked = 1'b0;

  // per-carrier model of the specification
  reg  [           15:0] written      [LIVE];
  reg                    dropped      [LIVE];
  reg  [           15:0] reported     [LIVE];
  reg  [HELD_SLOTS*16-1:0] held_seq   [LIVE];
  reg  [ HELD_SLOTS-1:0] held_drop    [LIVE];
  reg  [ HELD_SLOTS-1:0] held_tracked [LIVE];
  reg  [    HELD_AW-1:0] held_in      [LIVE];
  reg  [    HELD_AW-1:0] held_out     [LIVE];
  reg                    tracked_seen = 1'b0;
  reg  [           31:0] tracked_data;

  initial begin
    for (int c = 0; c < LIVE; c++) begin
      written[c]  = 16'd0;
      dropped[c]  = 1'b0;
      reported[c] = 16'd0;
      held_in[c]  = '0;
      held_out[c] = '0;
    end
  end

  for (genvar c = 0; c < LIVE; c++) begin : g_model
    wire token = dmp_valid && dmp_slot == SLOT_W'(c);
    wire drop_here = drop_valid && drop_slot == SLOT_W'(c);
    wire kept = last_valid && last_slot == SLOT_W'(c) && !drop_here;

    always @(posedge clk) begin
      if (checking) begin
        // every symbol takes the next number, and at the fifo write it is kept unless dropped
        if (token) written[c] <= written[c] + 1'b1;
        if (drop_here) dropped[c] <= 1'b1;
        else if (kept) dropped[c] <= 1'b0;
        if (drop_here && reported[c] != COUNT_MAX) reported[c] <= reported[c] + 1'b1;
        if (kept) begin
          held_seq[c][16*held_in[c]+:16] <= written[c] - 1'b1;
          held_drop[c][held_in[c]]      <= dropped[c];
          held_tracked[c][held_in[c]]   <= last_tracked;
          held_in[c]                    <= held_in[c] + 1'b1;
        end
        if (beat && beat_carrier == SLOT_W'(c)) held_out[c] <= held_out[c] + 1'b1;
      end
    end
  end

  // tracked symbol, picked by a free input at any token of the tracked carrier
  wire track_token = dmp_valid && dmp_slot == SLOT_W'(track_carrier) && dmp_pick && !tracked_seen;

  always @(posedge clk) begin
    last_valid   <= dmp_valid && rst_n;
    last_slot    <= dmp_slot;
    last_tracked <= checking && track_token;
    if (checking && track_token) begin
      tracked_seen <= 1'b1;
      tracked_data <= dmp_data;
    end
  end

  // environment
  always @* begin
    // symbols of one carrier are at least 2N cycles apart, and the unit's
    // write word needs two, so only back-to-back symbols of a carrier are excluded
    if (dmp_valid && last_valid) assume (dmp_slot != last_slot);
`ifdef QUIET_BUS
    assume (!apb_request);
`endif
`ifdef DROPS_READS
    // only reads of the drop counters
    if (apb_request) begin
      assume (!apb_write && apb_addr[15:7] == PZL_CARRIER_BASE[15:7]
              && apb_addr[5:2] == PZL_CREG_DROPS[5:2]);
    end
`endif
    // two carriers live, the other six stay disabled
    if (dmp_valid) assume (dmp_slot < SLOT_W'(LIVE));
    if (ing_gap_valid) assume (ing_gap_slot < SLOT_W'(LIVE));
    for (int r = 0; r < NUM_REPORTS; r++) begin
      if (applied_valid[r]) assume (applied_slot[3*r+:SLOT_W] < SLOT_W'(LIVE));
    end
    assume (ing_active_enable[NUM_CARRIERS-1:LIVE] == '0);
    if (apb_request && apb_write && {apb_addr[15:2], 2'b00} == COMMIT_ADDR) begin
      assume (apb_data[NUM_CARRIERS-1:LIVE] == '0);
    end

    // no ring-ratio computation, no counter clear
    if (apb_request && apb_write && apb_addr >= PZL_CARRIER_BASE && apb_addr < 16'h1000) begin
      assume (apb_addr[5:2] != PZL_CREG_RING[5:2]);
      assume (apb_addr[5:2] != PZL_CREG_DROPS[5:2]);
    end
  end

  // properties, named as their concurrent forms in pzl_formal_props
  wire [HELD_AW-1:0] beat_head = held_out[beat_carrier[0]];
  wire               beat_held = held_in[beat_carrier[0]] != beat_head;
  wire [       15:0] beat_expected = held_seq[beat_carrier[0]][16*beat_head+:16];
  wire               beat_dropped = held_drop[beat_carrier[0]][beat_head];
  wire               tracked_beat = beat && beat_carrier < SLOT_W'(LIVE) && held_tracked[beat_carrier[0]][beat_head];
  wire        drops_read = access && !pwrite && carrier_space && carrier_index < 6'(LIVE)
                           && carrier_offset == PZL_CREG_DROPS;
  wire [15:0] drops_reported = reported[carrier_index[0]];

`ifdef CHECK_FIFO
  always @* begin
    if (checking && beat) pzl_formal_sequence: assert (beat_held && beat_seq == beat_expected);
  end

  always @* begin
    if (checking && m_axis_tvalid) begin
      pzl_formal_fifo_read: assert (beat_carrier < SLOT_W'(LIVE) && beat_held && beat_seq == beat_expected);
    end
  end

  always @* begin
    if (checking && beat) pzl_formal_drop_flag: assert (beat_drop == beat_dropped);
  end

  for (genvar c = 0; c < LIVE; c++) begin : g_held
    always @* begin
      if (checking) begin
        pzl_formal_held: assert (HELD_AW'(held_in[c] - held_out[c])
                                 <= HELD_AW'(PZL_FIFO_DEPTH + PZL_CTX_QUEUE_DEPTH));
      end
    end
  end


  always @* begin
    if (checking && !backpressure && m_axis_tvalid) pzl_formal_no_drop: assert (!beat_drop);
  end
`endif

`ifdef CHECK_CONTENT
  always @* begin
    if (checking && tracked_beat) pzl_formal_content: assert (tracked_seen && m_axis_tdata[31:0] == tracked_data);
  end
`endif

`ifdef CHECK_DROP_COUNT
  always @* begin
    if (checking && drops_read) begin
      pzl_formal_drop_count: assert (prdata[15:0] == drops_reported);
    end
  end
`endif

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_beat_first: cover (beat && beat_carrier == 3'd0);
      pzl_formal_cover_beat_second: cover (beat && beat_carrier == 3'd1);
      pzl_formal_cover_tracked: cover (tracked_seen && tracked_beat);
      pzl_formal_cover_stall: cover (m_axis_tvalid && !m_axis_tready && beat_seq == 16'd3);
    end
  end
`endif

endmodule
