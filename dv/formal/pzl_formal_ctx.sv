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
    input wire [15:0] track_seq_in,
    input wire        backpressure_in
);

  `include "pzl_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam LIVE = 2;
  localparam NUM_REPORTS = 6;
  localparam [15:0] COMMIT_ADDR = PZL_REG_COMMIT;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  // reset in the first cycle only
  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // chosen once
  reg        started = 1'b0;
  reg        track_carrier_q;
  reg [15:0] track_seq_q;
  reg        backpressure_q;
  wire       track_carrier = started ? track_carrier_q : track_carrier_in;
  wire [15:0] track_seq = started ? track_seq_q : track_seq_in;
  wire       backpressure = started ? backpressure_q : backpressure_in;

  always @(posedge clk) begin
    started         <= 1'b1;
    track_carrier_q <= track_carrier;
    track_seq_q     <= track_seq;
    backpressure_q  <= backpressure;
  end

  // unit inputs, registered so that they change at clock edges only
  reg                    m_axis_tready;
  reg                    dmp_valid;
  reg [      SLOT_W-1:0] dmp_slot;
  reg                    dmp_apply;
  reg [            31:0] dmp_data;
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

  // per-carrier model of the specification
  reg  [      15:0] written       [LIVE];
  reg  [      15:0] next_out      [LIVE];
  reg  [      15:0] lost_seen     [LIVE];
  reg               tracked_seen = 1'b0;
  reg  [      31:0] tracked_data;

  initial begin
    for (int c = 0; c < LIVE; c++) begin
      written[c]     = 16'd0;
      next_out[c]    = 16'd0;
      lost_seen[c]   = 16'd0;
    end
  end

  for (genvar c = 0; c < LIVE; c++) begin : g_model
    wire token = dmp_valid && dmp_slot == SLOT_W'(c);

    always @(posedge clk) begin
      if (checking) begin
        // symbols written and seen at the sink
        if (token) written[c] <= written[c] + 1'b1;
        if (beat && beat_carrier == SLOT_W'(c)) begin
          next_out[c]  <= beat_seq + 1'b1;
          lost_seen[c] <= lost_seen[c] + (beat_seq - next_out[c]);
        end
      end
    end
  end

  // tracked symbol
  wire track_token = dmp_valid && dmp_slot == SLOT_W'(track_carrier)
                     && written[track_carrier] == track_seq;

  always @(posedge clk) begin
    if (checking && track_token) begin
      tracked_seen <= 1'b1;
      tracked_data <= dmp_data;
    end
  end

  // the previous symbol token, for the spacing of one carrier's symbols
  reg              last_valid;
  reg [SLOT_W-1:0] last_slot;

  always @(posedge clk) begin
    last_valid <= dmp_valid;
    last_slot  <= dmp_slot;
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
  wire [15:0] beat_next = next_out[beat_carrier[0]];
  wire [15:0] beat_written = written[beat_carrier[0]];
  wire        tracked_beat = beat && beat_carrier == SLOT_W'(track_carrier) && beat_seq == track_seq;
  wire        drops_read = access && !pwrite && carrier_space && carrier_index < 6'(LIVE)
                           && carrier_offset == PZL_CREG_DROPS;
  wire [15:0] drops_lost = lost_seen[carrier_index[0]];
  wire [15:0] drops_open = written[carrier_index[0]] - next_out[carrier_index[0]];

`ifdef CHECK_FIFO
  always @* begin
    if (checking && beat) pzl_formal_sequence: assert (beat_seq - beat_next < beat_written - beat_next);
  end

  always @* begin
    if (checking && m_axis_tvalid) begin
      pzl_formal_fifo_read: assert (beat_carrier < SLOT_W'(LIVE) && beat_seq - beat_next < beat_written - beat_next);
    end
  end

  always @* begin
    if (checking && beat) pzl_formal_drop_flag: assert (beat_drop == (beat_seq != beat_next));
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
      pzl_formal_drop_count: assert (prdata[15:0] >= drops_lost && prdata[15:0] - drops_lost <= drops_open);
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
