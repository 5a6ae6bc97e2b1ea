module pzl_formal_iso (
    input wire         apb_request,
    input wire         apb_write,
    input wire [ 15:0] apb_addr,
    input wire [ 31:0] apb_data,
    input wire [  3:0] apb_strb,
    input wire [  5:0] other_offset,
    input wire [ 31:0] other_data,
    input wire [  1:0] sink_ready,
    input wire [  1:0] token_valid,
    input wire [  5:0] token_slot,
    input wire [  1:0] token_apply,
    input wire [ 63:0] token_data,
    input wire [ 11:0] report_valid,
    input wire [ 35:0] report_slot,
    input wire [  1:0] gap_valid,
    input wire [  5:0] gap_slot,
    input wire         slot_error,
    input wire         sample_idle,
    input wire         resync_busy,
    input wire [ 15:0] active_enable,
    input wire [ 11:0] lock_in,
    input wire [127:0] freq_in,
    input wire [ 63:0] esn0_in,
    input wire [ 63:0] agc_gain_in,
    input wire [ 11:0] active_set_in,
    input wire [ 15:0] coef_data_in,
    input wire         carrier_a_in,
    input wire [ 15:0] track_seq_in,
    input wire         backpressure_in
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam LIVE = 2;
  localparam NUM_REPORTS = 6;
  localparam COPIES = 2;
  localparam DEPTH = PZL_CTX_QUEUE_DEPTH;
  localparam ENTRY_W = PZL_CTX_ENTRY_W;
  localparam WORD_W = 1 + PZL_SEQ_W + PZL_FIFO_AW;
  localparam [15:0] COMMIT_ADDR = PZL_REG_COMMIT;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // chosen once
  reg        started = 1'b0;
  reg        carrier_a_q;
  reg [15:0] track_seq_q;
  reg        backpressure_q;
  wire       carrier_a = started ? carrier_a_q : carrier_a_in;
  wire [15:0] track_seq = started ? track_seq_q : track_seq_in;
  wire       carrier_b = !carrier_a;

`ifdef BACKPRESSURE
  wire       backpressure = started ? backpressure_q : backpressure_in;
`else
  wire       backpressure = 1'b0;
`endif

  always @(posedge clk) begin
    started        <= 1'b1;
    carrier_a_q    <= carrier_a;
    track_seq_q    <= track_seq;
    backpressure_q <= backpressure;
  end

  // the second copy sees other offsets and data in carrier b's block and its own COMMIT bit of b
  wire        b_block = apb_addr[15:6] == PZL_CARRIER_BASE[15:6] + 10'(carrier_b);
  wire        commit_addr = {apb_addr[15:2], 2'b00} == COMMIT_ADDR;
  wire [15:0] second_addr = b_block ? {apb_addr[15:6], other_offset} : apb_addr;
  wire [31:0] b_bit = 32'd1 << carrier_b;
  wire [31:0] commit_mix = (apb_data & ~b_bit) | (other_data & b_bit);
  wire [31:0] second_data = b_block ? other_data : commit_addr ? commit_mix : apb_data;

  // unit inputs, registered so that they change at clock edges only
  reg  [        COPIES-1:0] sink_q;
  reg  [        COPIES-1:0] dmp_valid;
  reg  [ SLOT_W*COPIES-1:0] dmp_slot;
  reg  [        COPIES-1:0] dmp_apply;
  reg  [              63:0] dmp_data;
  reg  [              11:0] applied_valid;
  reg  [              35:0] applied_slot;
  reg  [        COPIES-1:0] ing_gap_valid;
  reg  [ SLOT_W*COPIES-1:0] ing_gap_slot;
  reg                       ing_slot_error;
  reg                       ing_idle;
  reg                       ing_resync_busy;
  reg  [              15:0] ing_active_enable;
  reg  [              11:0] lock_q;
  reg  [             127:0] freq_q;
  reg  [              63:0] esn0_q;
  reg  [              63:0] agc_gain_q;
  reg  [              11:0] active_set_q;
  reg  [              15:0] coef_data_q;

  always @(posedge clk) begin
    sink_q            <= sink_ready;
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
    ing_resync_busy   <= resync_busy;
    ing_active_enable <= active_enable;
    lock_q            <= lock_in;
    freq_q            <= freq_in;
    esn0_q            <= esn0_in;
    agc_gain_q        <= agc_gain_in;
    active_set_q      <= active_set_in;
    coef_data_q       <= coef_data_in;
  end

  // without backpressure the sink is always ready
  wire [COPIES-1:0] m_axis_tready = backpressure ? sink_q : {COPIES{1'b1}};

  wire [COPIES-1:0] psel;
  wire [COPIES-1:0] penable;
  wire [COPIES-1:0] pwrite;
  wire [      31:0] paddr;
  wire [      63:0] pwdata;
  wire [       7:0] pstrb;
  wire [COPIES-1:0] pready;
  wire [      63:0] prdata;
  wire [COPIES-1:0] pslverr;
  wire [COPIES-1:0] m_axis_tvalid;
  wire [     127:0] m_axis_tdata;

  // unit outputs per copy
  wire [32*NUM_CARRIERS-1:0] shadow_cfg    [COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_step   [COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_tloop  [COPIES];
  wire [24*NUM_CARRIERS-1:0] shadow_tpull  [COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_cloop  [COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_cacq   [COPIES];
  wire [11*NUM_CARRIERS-1:0] shadow_ring   [COPIES];
  wire [48*NUM_CARRIERS-1:0] shadow_apsk   [COPIES];
  wire [   NUM_CARRIERS-1:0] pending       [COPIES];
  wire [   NUM_CARRIERS-1:0] mark_pending  [COPIES];
  wire [   NUM_CARRIERS-1:0] direct_apply  [COPIES];
  wire                       resync        [COPIES];
  wire [              191:0] globals       [COPIES];

  // readback inputs, live carriers only
  wire [   NUM_CARRIERS-1:0] ted_lock      [COPIES];
  wire [   NUM_CARRIERS-1:0] cpr_lock      [COPIES];
  wire [   NUM_CARRIERS-1:0] cpr_acquiring [COPIES];
  wire [32*NUM_CARRIERS-1:0] cpr_freq      [COPIES];
  wire [16*NUM_CARRIERS-1:0] dmp_esn0      [COPIES];
  wire [16*NUM_CARRIERS-1:0] ing_agc_gain  [COPIES];
  wire [ 3*NUM_CARRIERS-1:0] mf_active_set [COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    assign ted_lock[k]      = NUM_CARRIERS'(lock_q[6*k+:2]);
    assign cpr_lock[k]      = NUM_CARRIERS'(lock_q[6*k+2+:2]);
    assign cpr_acquiring[k] = NUM_CARRIERS'(lock_q[6*k+4+:2]);
    assign cpr_freq[k]      = (32 * NUM_CARRIERS)'(freq_q[64*k+:64]);
    assign dmp_esn0[k]      = (16 * NUM_CARRIERS)'(esn0_q[32*k+:32]);
    assign ing_agc_gain[k]  = (16 * NUM_CARRIERS)'(agc_gain_q[32*k+:32]);
    assign mf_active_set[k] = (3 * NUM_CARRIERS)'(active_set_q[6*k+:6]);

    pzl_formal_apb u_apb (
        .clk          (clk),
        .rst_n        (rst_n),
        .request      (apb_request),
        .request_write(apb_write),
        .request_addr (k == 0 ? apb_addr : second_addr),
        .request_data (k == 0 ? apb_data : second_data),
        .request_strb (apb_strb),
        .pready       (pready[k]),
        .psel         (psel[k]),
        .penable      (penable[k]),
        .pwrite       (pwrite[k]),
        .paddr        (paddr[16*k+:16]),
        .pwdata       (pwdata[32*k+:32]),
        .pstrb        (pstrb[4*k+:4])
    );

    pzl_ctx #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_ctx (
        .clk              (clk),
        .rst_n            (rst_n),
        .psel             (psel[k]),
        .penable          (penable[k]),
        .pwrite           (pwrite[k]),
        .paddr            (paddr[16*k+:16]),
        .pwdata           (pwdata[32*k+:32]),
        .pstrb            (pstrb[4*k+:4]),
        .pprot            (3'd0),
        .prdata           (prdata[32*k+:32]),
        .pready           (pready[k]),
        .pslverr          (pslverr[k]),
        .m_axis_tvalid    (m_axis_tvalid[k]),
        .m_axis_tready    (m_axis_tready[k]),
        .m_axis_tdata     (m_axis_tdata[64*k+:64]),
        .irq              (),
        .ing_gap_valid    (ing_gap_valid[k]),
        .ing_gap_slot     (ing_gap_slot[SLOT_W*k+:SLOT_W]),
        .ing_slot_error   (ing_slot_error),
        .ing_aligned      (!ing_idle),
        .ing_resync_busy  (ing_resync_busy),
        .ing_idle         (ing_idle),
        .ing_applied_valid(applied_valid[6*k+0]),
        .ing_applied_slot (applied_slot[18*k+0+:SLOT_W]),
        .ing_active_enable(ing_active_enable[8*k+:8]),
        .ing_agc_gain     (ing_agc_gain[k]),
        .mf_applied_valid (applied_valid[6*k+1]),
        .mf_applied_slot  (applied_slot[18*k+3+:SLOT_W]),
        .mf_active_set    (mf_active_set[k]),
        .mf_coef_rd_data  (coef_data_q),
        .itp_applied_valid(applied_valid[6*k+2]),
        .itp_applied_slot (applied_slot[18*k+6+:SLOT_W]),
        .ted_applied_valid(applied_valid[6*k+3]),
        .ted_applied_slot (applied_slot[18*k+9+:SLOT_W]),
        .ted_lock         (ted_lock[k]),
        .cpr_applied_valid(applied_valid[6*k+4]),
        .cpr_applied_slot (applied_slot[18*k+12+:SLOT_W]),
        .cpr_lock         (cpr_lock[k]),
        .cpr_acquiring    (cpr_acquiring[k]),
        .cpr_freq         (cpr_freq[k]),
        .dmp_valid        (dmp_valid[k]),
        .dmp_slot         (dmp_slot[SLOT_W*k+:SLOT_W]),
        .dmp_apply        (dmp_apply[k]),
        .dmp_llr          (dmp_data[32*k+:24]),
        .dmp_hard         (dmp_data[32*k+24+:4]),
        .dmp_mod          (dmp_data[32*k+28+:2]),
        .dmp_tlock        (dmp_data[32*k+30]),
        .dmp_clock        (dmp_data[32*k+31]),
        .dmp_applied_valid(applied_valid[6*k+5]),
        .dmp_applied_slot (applied_slot[18*k+15+:SLOT_W]),
        .dmp_esn0         (dmp_esn0[k]),
        .ctx_shadow_cfg   (shadow_cfg[k]),
        .ctx_shadow_step  (shadow_step[k]),
        .ctx_shadow_tloop (shadow_tloop[k]),
        .ctx_shadow_tpull (shadow_tpull[k]),
        .ctx_shadow_cloop (shadow_cloop[k]),
        .ctx_shadow_cacq  (shadow_cacq[k]),
        .ctx_shadow_ring  (shadow_ring[k]),
        .ctx_shadow_apsk  (shadow_apsk[k]),
        .ctx_pending      (pending[k]),
        .ctx_mark_pending (mark_pending[k]),
        .ctx_direct_apply (direct_apply[k]),
        .ctx_align_hold   (),
        .ctx_resync       (resync[k]),
        .ctx_agc          (globals[k][0+:32]),
        .ctx_llr_scale    (globals[k][32+:32]),
        .ctx_tlock        (globals[k][64+:32]),
        .ctx_clock        (globals[k][96+:32]),
        .ctx_rho_min      (globals[k][128+:32]),
        .ctx_est          (globals[k][160+:32]),
        .ctx_coef_wr_valid(),
        .ctx_coef_wr_set  (),
        .ctx_coef_wr_index(),
        .ctx_coef_wr_data (),
        .ctx_coef_rd_set  (),
        .ctx_coef_rd_index()
    );
  end

  // tokens of carrier a are equal in both copies, those of b are free
  wire [SLOT_W-1:0] token_slot_of [COPIES];
  wire [COPIES-1:0] token_a;

  for (genvar k = 0; k < COPIES; k++) begin : g_token
    assign token_slot_of[k] = dmp_slot[SLOT_W*k+:SLOT_W];
    assign token_a[k] = dmp_valid[k] && token_slot_of[k] == SLOT_W'(carrier_a);
  end

  // the previous symbol token of each copy, for the spacing of one carrier's symbols
  reg [       COPIES-1:0] last_valid = '0;
  reg [SLOT_W*COPIES-1:0] last_slot;

  always @(posedge clk) begin
    last_valid <= dmp_valid & {COPIES{rst_n}};
    last_slot  <= dmp_slot;
  end

  // cut ring-ratio output, equal in both copies when both started from the same gamma
  wire [PZL_CTX_RING_STEP_W-1:0] ring_step  [COPIES];
  wire [         COPIES-1:0] ring_request;
  wire [         COPIES-1:0] ring_done;
  wire [     PZL_RING_W-1:0] ring_gamma [COPIES];
  wire [ PZL_CTX_APSK_W-1:0] ring_apsk  [COPIES];
  reg  [     PZL_RING_W-1:0] ring_start [COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_ring
    assign ring_step[k]    = g_copy[k].u_ctx.u_ring.step_q;
    assign ring_request[k] = g_copy[k].u_ctx.ctx_ring_request;
    assign ring_done[k]    = g_copy[k].u_ctx.ctx_ring_done;
    assign ring_gamma[k]   = g_copy[k].u_ctx.ctx_ring_gamma;
    assign ring_apsk[k]    = g_copy[k].u_ctx.ctx_ring_apsk;

    always @(posedge clk) begin
      if (ring_request[k] && ring_step[k] == '0) ring_start[k] <= ring_gamma[k];
    end
  end

  // environment
  always @* begin
    for (int k = 0; k < COPIES; k++) begin
      // symbols of one carrier are at least 2N cycles apart, and the write word of
      // the egress needs two, so only back-to-back symbols of a carrier are excluded
      if (dmp_valid[k] && last_valid[k]) begin
        assume (dmp_slot[SLOT_W*k+:SLOT_W] != last_slot[SLOT_W*k+:SLOT_W]);
      end
      if (dmp_valid[k]) assume (dmp_slot[SLOT_W*k+:SLOT_W] < SLOT_W'(LIVE));
      if (ing_gap_valid[k]) assume (ing_gap_slot[SLOT_W*k+:SLOT_W] < SLOT_W'(LIVE));
      for (int r = 0; r < NUM_REPORTS; r++) begin
        if (applied_valid[6*k+r]) assume (applied_slot[18*k+3*r+:SLOT_W] < SLOT_W'(LIVE));
      end
      assume (ing_active_enable[8*k+LIVE+:NUM_CARRIERS-LIVE] == '0);
    end

    assume (token_a[0] == token_a[1]);
    if (token_a[0]) assume (dmp_apply[0] == dmp_apply[1] && dmp_data[31:0] == dmp_data[63:32]);
    for (int r = 0; r < NUM_REPORTS; r++) begin
      assume ((applied_valid[r] && applied_slot[3*r+:SLOT_W] == SLOT_W'(carrier_a))
              == (applied_valid[6+r] && applied_slot[18+3*r+:SLOT_W] == SLOT_W'(carrier_a)));
    end
    assume ((ing_gap_valid[0] && ing_gap_slot[0+:SLOT_W] == SLOT_W'(carrier_a))
            == (ing_gap_valid[1] && ing_gap_slot[SLOT_W+:SLOT_W] == SLOT_W'(carrier_a)));
    assume (ing_active_enable[carrier_a] == ing_active_enable[8+carrier_a]);

    // readback and set inputs of carrier a
    assume (ted_lock[0][carrier_a] == ted_lock[1][carrier_a]
            && cpr_lock[0][carrier_a] == cpr_lock[1][carrier_a]
            && cpr_acquiring[0][carrier_a] == cpr_acquiring[1][carrier_a]
            && cpr_freq[0][32*carrier_a+:32] == cpr_freq[1][32*carrier_a+:32]
            && dmp_esn0[0][16*carrier_a+:16] == dmp_esn0[1][16*carrier_a+:16]
            && ing_agc_gain[0][16*carrier_a+:16] == ing_agc_gain[1][16*carrier_a+:16]
            && mf_active_set[0][3*carrier_a+:3] == mf_active_set[1][3*carrier_a+:3]);

`ifdef QUIET_BUS
    assume (!apb_request);
`endif

    // two carriers live
    if (apb_request && apb_write && commit_addr) assume (apb_data[NUM_CARRIERS-1:LIVE] == '0);

    // the 24-cycle ring stall holds the bus, so a ring stall of b starts in both copies or in neither
    assume (ring_request[0] == ring_request[1]);

    // the ring-ratio unit's output depends only on the gamma taken in its first step
    if (ring_done[0] && ring_done[1] && ring_start[0] == ring_start[1]) assume (ring_apsk[0] == ring_apsk[1]);
  end

  // beats of carrier a
  wire [COPIES-1:0] beat_a;

  for (genvar k = 0; k < COPIES; k++) begin : g_beat
    assign beat_a[k] = m_axis_tvalid[k]
                       && m_axis_tdata[64*k+PZL_BEAT_CARRIER_LSB+:PZL_BEAT_CARRIER_W] == PZL_BEAT_CARRIER_W'(carrier_a);
  end

`ifdef CHECK_ISO_BEATS
  always @* begin
    if (checking) begin
      pzl_formal_iso_beats: assert (beat_a[0] == beat_a[1] && (!beat_a[0] || m_axis_tdata[63:0] == m_axis_tdata[127:64]));
    end
  end
`endif

  // readback of carrier a's block and of the global registers that no other carrier changes
  wire [15:0] read_address = {paddr[15:2], 2'b00};
  wire        read_access = psel[0] && penable[0] && pready[0] && !pwrite[0];
  wire        a_block = read_address[15:6] == PZL_CARRIER_BASE[15:6] + 10'(carrier_a);
  wire        compared_global = read_address < PZL_CTX_GLOBAL_END && read_address != PZL_REG_IRQ_STATUS;
  // under backpressure a's drops depend on the sink and the arbitration
  wire        drops_read = read_address[5:0] == PZL_CREG_DROPS;
  wire [31:0] read_mask = read_address == COMMIT_ADDR ? 32'd1 << carrier_a
                          : (a_block && drops_read && backpressure) ? 32'd0 : ~32'd0;

  // the error of an access to b's block or to the coefficients, whose lock reads every carrier's set, may differ
  wire [15:0] access_address = paddr[15:0];
  wire        coef_access = access_address >= PZL_COEF_BASE;
  wire        b_access = access_address[15:6] == PZL_CARRIER_BASE[15:6] + 10'(carrier_b);

`ifdef CHECK_ISO_CONFIG
  always @* begin
    if (checking) begin
      pzl_formal_iso_config: assert (pready[0] == pready[1] && globals[0] == globals[1]
          && resync[0] == resync[1]
          && shadow_cfg[0][32*carrier_a+:32] == shadow_cfg[1][32*carrier_a+:32]
          && shadow_step[0][32*carrier_a+:32] == shadow_step[1][32*carrier_a+:32]
          && shadow_tloop[0][32*carrier_a+:32] == shadow_tloop[1][32*carrier_a+:32]
          && shadow_tpull[0][24*carrier_a+:24] == shadow_tpull[1][24*carrier_a+:24]
          && shadow_cloop[0][32*carrier_a+:32] == shadow_cloop[1][32*carrier_a+:32]
          && shadow_cacq[0][32*carrier_a+:32] == shadow_cacq[1][32*carrier_a+:32]
          && shadow_ring[0][11*carrier_a+:11] == shadow_ring[1][11*carrier_a+:11]
          && shadow_apsk[0][48*carrier_a+:48] == shadow_apsk[1][48*carrier_a+:48]
          && pending[0][carrier_a] == pending[1][carrier_a]
          && mark_pending[0][carrier_a] == mark_pending[1][carrier_a]
          && direct_apply[0][carrier_a] == direct_apply[1][carrier_a]);
      if (read_access && (a_block || compared_global)) begin
        pzl_formal_iso_readback: assert (((prdata[31:0] ^ prdata[63:32]) & read_mask) == '0
                                         && pslverr[0] == pslverr[1]);
      end
      if (psel[0] && penable[0] && pready[0] && !coef_access && !b_access) begin
        pzl_formal_iso_errors: assert (pslverr[0] == pslverr[1]);
      end
    end
  end
`endif

  // beat of carrier a with the tracked sequence number, for runs with backpressure
  reg        seen          [COPIES];
  reg [63:0] tracked_beat  [COPIES];

  initial begin
    for (int k = 0; k < COPIES; k++) seen[k] = 1'b0;
  end

  wire [COPIES-1:0] tracked;

  for (genvar k = 0; k < COPIES; k++) begin : g_track
    wire [63:0] beat = m_axis_tdata[64*k+:64];
    assign tracked[k] = beat_a[k] && m_axis_tready[k] && beat[PZL_BEAT_SEQ_LSB+:PZL_SEQ_W] == track_seq;

    always @(posedge clk) begin
      if (checking && tracked[k]) begin
        seen[k]         <= 1'b1;
        tracked_beat[k] <= beat;
      end
    end
  end

  // which symbols are dropped depends on the sink and the shared arbitration, so DROP is not compared
  wire [63:0] compare_mask = ~(64'd1 << PZL_BEAT_DROP_BIT);
  wire [63:0] first_beat = tracked[0] ? m_axis_tdata[63:0] : tracked_beat[0];
  wire [63:0] second_beat = tracked[1] ? m_axis_tdata[127:64] : tracked_beat[1];

`ifdef CHECK_ISO_TRACKED
  always @* begin
    if (checking && (tracked[0] || seen[0]) && (tracked[1] || seen[1])) begin
      pzl_formal_iso_tracked: assert (((first_beat ^ second_beat) & compare_mask) == 64'd0);
    end
  end
`endif

`ifdef COVER
  // a beat of carrier b in the second copy only, in the cycle before
  reg b_beat_q = 1'b0;

  always @(posedge clk) begin
    b_beat_q <= m_axis_tvalid[1] && !beat_a[1] && !m_axis_tvalid[0];
  end

  always @* begin
    if (checking) begin
      pzl_formal_cover_iso_both: cover (seen[0] && seen[1]);
      pzl_formal_cover_iso_other: cover (beat_a[0] && beat_a[1] && b_beat_q);
      pzl_formal_cover_iso_commit: cover (direct_apply[0][carrier_a] && pending[0][carrier_b] != pending[1][carrier_b]);
      pzl_formal_cover_iso_read: cover (read_access && a_block && prdata[31:0] != '0);
      pzl_formal_cover_iso_ring: cover (ring_done[0] && ring_start[0] != ring_start[1]);
    end
  end
`endif

  // unit state named by the invariants
  localparam LOAD_W = $clog2(2 * NUM_CARRIERS + 1);

  wire [NUM_CARRIERS-1:0]    word_valid   [COPIES];
  wire [WORD_W-1:0]          word_read    [COPIES];
  wire [WORD_W-1:0]          word_a       [COPIES];
  wire                       valid_s0     [COPIES];
  wire [SLOT_W-1:0]          slot_s0      [COPIES];
  wire                       apply_s0     [COPIES];
  wire [31:0]                token_s0     [COPIES];
  wire                       inflight     [COPIES];
  wire [SLOT_W-1:0]          inflight_carrier [COPIES];
  wire [PZL_FIFO_W-1:0]      inflight_entry   [COPIES];
  wire                       read_bank    [COPIES];
  wire [DEPTH-1:0]           queue_valid  [COPIES];
  wire [ENTRY_W-1:0]         queue_head   [COPIES];
  wire [PZL_CTX_COUNT_W-1:0] count        [COPIES][NUM_CARRIERS];
  wire [PZL_FIFO_AW-1:0]     read_pointer [COPIES][NUM_CARRIERS];
  wire [PZL_FIFO_AW-1:0]     write_pointer[COPIES][LIVE];
  wire [PZL_FIFO_W-1:0]      read_row_a   [COPIES];

  wire [NUM_CARRIERS-1:0]    pending_row  [COPIES];
  wire [PZL_CTX_REPORT_W-1:0] report_a    [COPIES];
  wire [LOAD_W-1:0]          load_a       [COPIES];
  wire                       enabled_a    [COPIES];
  wire [PZL_CTX_DRAIN_W-1:0] drain_a      [COPIES];
  wire [PZL_CTX_DRAIN_W-1:0] idle_run     [COPIES];
  wire [PZL_CNT_W-1:0]       gaps_a       [COPIES];
  wire [PZL_CNT_W-1:0]       drops_a      [COPIES];
  wire [PZL_CNT_W-1:0]       slot_errors  [COPIES];
  wire [PZL_IRQ_W-1:0]       irq_enable   [COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_state
    assign word_valid[k]       = g_copy[k].u_ctx.u_egress.word_valid_q;
    assign word_read[k]        = g_copy[k].u_ctx.u_egress.u_write_word.g_flops.rd_data_q;
    assign word_a[k]           = g_copy[k].u_ctx.u_egress.u_write_word.g_flops.row_data[WORD_W*carrier_a+:WORD_W];
    assign valid_s0[k]         = g_copy[k].u_ctx.u_egress.valid_s0;
    assign slot_s0[k]          = g_copy[k].u_ctx.u_egress.slot_s0;
    assign apply_s0[k]         = g_copy[k].u_ctx.u_egress.apply_s0;
    assign token_s0[k]         = g_copy[k].u_ctx.u_egress.token_s0;
    assign inflight[k]         = g_copy[k].u_ctx.u_egress.inflight_s1;
    assign inflight_carrier[k] = g_copy[k].u_ctx.u_egress.inflight_carrier_s1;
    assign inflight_entry[k]   = g_copy[k].u_ctx.u_egress.read_data_s1;
    assign read_bank[k]        = g_copy[k].u_ctx.u_egress.u_fifo_ram.g_macro.rd_bank_q;
    assign queue_valid[k]      = g_copy[k].u_ctx.u_egress.queue_valid;
    assign queue_head[k]       = g_copy[k].u_ctx.u_egress.queue_data[ENTRY_W-1:0];
    assign read_row_a[k]       = g_copy[k].u_ctx.u_egress.u_fifo_ram.g_macro.g_bank[0].g_column[0].g_tile_128x64.u_tile.mem[{SLOT_W'(carrier_a), read_pointer[k][carrier_a]}][PZL_FIFO_W-1:0];

    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
      assign count[k][c]        = g_copy[k].u_ctx.u_egress.g_fifo[c].count_q;
      assign read_pointer[k][c] = g_copy[k].u_ctx.u_egress.g_fifo[c].read_pointer_q;
      assign pending_row[k][c]  = g_copy[k].u_ctx.u_commit.g_carrier[c].pending_q;
    end

    for (genvar c = 0; c < LIVE; c++) begin : g_live
      wire [WORD_W-1:0] word = g_copy[k].u_ctx.u_egress.u_write_word.g_flops.g_row[c].row_q;
      assign write_pointer[k][c] = word_valid[k][c] ? word[PZL_FIFO_AW-1:0] : '0;
    end

    assign report_a[k]    = carrier_a ? g_copy[k].u_ctx.u_commit.g_carrier[1].report_q : g_copy[k].u_ctx.u_commit.g_carrier[0].report_q;
    assign load_a[k]      = carrier_a ? g_copy[k].u_ctx.u_commit.g_carrier[1].load_q : g_copy[k].u_ctx.u_commit.g_carrier[0].load_q;
    assign enabled_a[k]   = carrier_a ? g_copy[k].u_ctx.u_commit.g_carrier[1].enabled_q : g_copy[k].u_ctx.u_commit.g_carrier[0].enabled_q;
    assign drain_a[k]     = carrier_a ? g_copy[k].u_ctx.u_commit.g_carrier[1].drain_q : g_copy[k].u_ctx.u_commit.g_carrier[0].drain_q;
    assign idle_run[k]    = g_copy[k].u_ctx.u_commit.idle_run_q;
    assign gaps_a[k]      = carrier_a ? g_copy[k].u_ctx.u_stats.g_counter[1].gaps_q : g_copy[k].u_ctx.u_stats.g_counter[0].gaps_q;
    assign drops_a[k]     = carrier_a ? g_copy[k].u_ctx.u_stats.g_counter[1].drops_q : g_copy[k].u_ctx.u_stats.g_counter[0].drops_q;
    assign slot_errors[k] = g_copy[k].u_ctx.u_stats.ctx_slot_errors;
    assign irq_enable[k]  = g_copy[k].u_ctx.u_stats.ctx_irq_enable;
  end

`ifndef SPEC_ONLY
`ifndef CHECK_ISO_TRACKED
  // each copy: the input stage follows the last token, and without backpressure a symbol
  // leaves in each cycle, so no fifo holds more than one symbol
  for (genvar k = 0; k < COPIES; k++) begin : g_flow
    wire [SLOT_W-1:0] last_slot_of = last_slot[SLOT_W*k+:SLOT_W];
    reg               fifo_ok;
    reg               flow_ok;

    always @* begin
      fifo_ok = !read_bank[k] && (!inflight[k] || inflight_carrier[k] < SLOT_W'(LIVE))
                && valid_s0[k] == last_valid[k]
                && (!valid_s0[k] || (slot_s0[k] == last_slot_of && slot_s0[k] < SLOT_W'(LIVE)
                    && (!word_valid[k][slot_s0[k]] || word_read[k] == g_copy[k].u_ctx.u_egress.word_stored_s0)));
      flow_ok = queue_valid[k][DEPTH-1:1] == '0 && 2'(count[k][0] != '0) + 2'(count[k][1] != '0) <= 2'd1
                && (!valid_s0[k] || count[k][slot_s0[k]] == '0);
      for (int c = 0; c < LIVE; c++) begin
        if (count[k][c] > PZL_CTX_COUNT_W'(PZL_FIFO_DEPTH)
            || write_pointer[k][c] - read_pointer[k][c] != count[k][c][PZL_FIFO_AW-1:0]) fifo_ok = 1'b0;
        if (count[k][c] > 1) flow_ok = 1'b0;
      end
      for (int c = LIVE; c < NUM_CARRIERS; c++) begin
        if (count[k][c] != '0 || word_valid[k][c]) fifo_ok = 1'b0;
      end
    end

    always @* begin
      if (checking) begin
        pzl_formal_iso_fifo_state: assert (fifo_ok);
        if (!backpressure) pzl_formal_iso_flow_state: assert (flow_ok);
      end
    end
  end

  // carrier a's write word, fifo row, read in flight and queue entry are equal in both copies
  wire a_s0 [COPIES];
  wire a_inflight [COPIES];
  wire a_head [COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_a
    assign a_s0[k]       = valid_s0[k] && slot_s0[k] == SLOT_W'(carrier_a);
    assign a_inflight[k] = inflight[k] && inflight_carrier[k] == SLOT_W'(carrier_a);
    assign a_head[k]     = queue_valid[k][0] && queue_head[k][ENTRY_W-1:PZL_FIFO_W] == PZL_BEAT_CARRIER_W'(carrier_a);
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_token_state: assert (a_s0[0] == a_s0[1]
          && (!a_s0[0] || (token_s0[0] == token_s0[1] && apply_s0[0] == apply_s0[1]))
          && word_valid[0][carrier_a] == word_valid[1][carrier_a]
          && (!word_valid[0][carrier_a] || word_a[0][PZL_FIFO_AW+:PZL_SEQ_W] == word_a[1][PZL_FIFO_AW+:PZL_SEQ_W]));
    end
    if (checking && !backpressure) begin
      pzl_formal_iso_egress_state: assert (word_valid[0][carrier_a] == word_valid[1][carrier_a]
          && (!word_valid[0][carrier_a] || word_a[0] == word_a[1])
          && count[0][carrier_a] == count[1][carrier_a]
          && read_pointer[0][carrier_a] == read_pointer[1][carrier_a]
          && (count[0][carrier_a] == '0 || read_row_a[0] == read_row_a[1])
          && a_inflight[0] == a_inflight[1] && (!a_inflight[0] || inflight_entry[0] == inflight_entry[1])
          && a_head[0] == a_head[1] && (!a_head[0] || queue_head[0] == queue_head[1]));
    end
  end

`ifdef CHECK_ISO_CONFIG
  // bus, registers and commit state of carrier a are equal in both copies
  wire [15:0] second_paddr = paddr[31:16];
  wire        paddr_b = paddr[15:6] == PZL_CARRIER_BASE[15:6] + 10'(carrier_b);
  wire        paddr_commit = {paddr[15:2], 2'b00} == COMMIT_ADDR;
  wire [31:0] data_mask = paddr_b ? 32'd0 : paddr_commit ? ~b_bit : ~32'd0;

  always @* begin
    if (checking) begin
      pzl_formal_iso_bus_state: assert (psel[0] == psel[1] && penable[0] == penable[1] && pwrite[0] == pwrite[1]
          && pstrb[3:0] == pstrb[7:4] && paddr[15:6] == second_paddr[15:6]
          && (paddr_b || paddr[15:0] == second_paddr)
          && ((pwdata[31:0] ^ pwdata[63:32]) & data_mask) == '0
          && (!psel[0] || !pwrite[0] || !paddr_commit || pwdata[NUM_CARRIERS-1:LIVE] == '0)
          && pending_row[0][NUM_CARRIERS-1:LIVE] == '0 && pending_row[1][NUM_CARRIERS-1:LIVE] == '0);
      pzl_formal_iso_ring_state: assert (ring_step[0] == ring_step[1] && ring_step[0] <= PZL_CTX_RING_STALL
          && (ring_step[0] == '0 || (ring_start[0] == pwdata[PZL_RING_W-1:0]
                                     && ring_start[1] == pwdata[32+:PZL_RING_W]
                                     && psel[0] && penable[0] && pwrite[0])));
      pzl_formal_iso_commit_state: assert (pending[0][carrier_a] == pending[1][carrier_a]
          && report_a[0] == report_a[1] && load_a[0] == load_a[1] && enabled_a[0] == enabled_a[1]
          && drain_a[0] == drain_a[1] && idle_run[0] == idle_run[1] && idle_run[0] <= PZL_CTX_DRAIN_W'(PZL_DRAIN_CYCLES)
          && load_a[0] <= LOAD_W'(2 * NUM_CARRIERS) && drain_a[0] <= PZL_CTX_DRAIN_W'(PZL_DRAIN_CYCLES));
      pzl_formal_iso_stats_state: assert (gaps_a[0] == gaps_a[1] && (backpressure || drops_a[0] == drops_a[1])
          && slot_errors[0] == slot_errors[1] && irq_enable[0] == irq_enable[1]);
    end
  end
`endif
`endif
`endif

endmodule
