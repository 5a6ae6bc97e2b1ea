module pzl_formal_iso (
    input wire        apb_request,
    input wire        apb_write,
    input wire [15:0] apb_addr,
    input wire [31:0] apb_data,
    input wire [ 3:0] apb_strb,
    input wire [ 5:0] other_offset,
    input wire [31:0] other_data,
    input wire [ 1:0] sink_ready,
    input wire [ 1:0] token_valid,
    input wire [ 5:0] token_slot,
    input wire [ 1:0] token_apply,
    input wire [63:0] token_data,
    input wire [11:0] report_valid,
    input wire [35:0] report_slot,
    input wire [ 1:0] gap_valid,
    input wire [ 5:0] gap_slot,
    input wire [ 1:0] slot_error,
    input wire        sample_idle,
    input wire [15:0] active_enable,
    input wire        shared_in,
    input wire [15:0] track_seq_in,
    input wire        backpressure_in
);

  `include "pzl_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam LIVE = 2;
  localparam NUM_REPORTS = 6;
  localparam COPIES = 2;
  localparam [15:0] COMMIT_ADDR = PZL_REG_COMMIT;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // chosen once
  reg        started = 1'b0;
  reg        shared_q;
  reg [15:0] track_seq_q;
  reg        backpressure_q;
  wire       shared = started ? shared_q : shared_in;
  wire [15:0] track_seq = started ? track_seq_q : track_seq_in;
  wire       backpressure = started ? backpressure_q : backpressure_in;
  wire       other = !shared;

  always @(posedge clk) begin
    started        <= 1'b1;
    shared_q       <= shared;
    track_seq_q    <= track_seq;
    backpressure_q <= backpressure;
  end

  // the second copy sees other data and offsets in the other carrier's block and commit bit
  wire        other_block = apb_addr[15:6] == PZL_CARRIER_BASE[15:6] + 10'(other);
  wire        commit_addr = {apb_addr[15:2], 2'b00} == COMMIT_ADDR;
  wire [15:0] second_addr = other_block ? {apb_addr[15:6], other_offset} : apb_addr;
  wire [31:0] commit_mix = (apb_data & ~(32'd1 << other)) | (other_data & (32'd1 << other));
  wire [31:0] second_data = other_block ? other_data : commit_addr ? commit_mix : apb_data;

  reg  [ COPIES-1:0] m_axis_tready;
  reg  [ COPIES-1:0] dmp_valid;
  reg  [ 2*SLOT_W-1:0] dmp_slot;
  reg  [ COPIES-1:0] dmp_apply;
  reg  [       63:0] dmp_data;
  reg  [       11:0] applied_valid;
  reg  [       35:0] applied_slot;
  reg  [ COPIES-1:0] ing_gap_valid;
  reg  [ 2*SLOT_W-1:0] ing_gap_slot;
  reg  [ COPIES-1:0] ing_slot_error;
  reg                ing_idle;
  reg  [       15:0] ing_active_enable;

  always @(posedge clk) begin
    m_axis_tready     <= sink_ready | {COPIES{!backpressure}};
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

  // configuration outputs per copy
  wire [32*NUM_CARRIERS-1:0] shadow_cfg  [COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_step [COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_tloop[COPIES];
  wire [24*NUM_CARRIERS-1:0] shadow_tpull[COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_cloop[COPIES];
  wire [32*NUM_CARRIERS-1:0] shadow_cacq [COPIES];
  wire [11*NUM_CARRIERS-1:0] shadow_ring [COPIES];
  wire [48*NUM_CARRIERS-1:0] shadow_apsk [COPIES];
  wire [   NUM_CARRIERS-1:0] pending     [COPIES];
  wire [   NUM_CARRIERS-1:0] direct_apply[COPIES];
  wire [              191:0] globals     [COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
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
        .ing_slot_error   (ing_slot_error[k]),
        .ing_aligned      (!ing_idle),
        .ing_resync_busy  (1'b0),
        .ing_idle         (ing_idle),
        .ing_applied_valid(applied_valid[6*k+0]),
        .ing_applied_slot (applied_slot[18*k+0+:SLOT_W]),
        .ing_active_enable(ing_active_enable[8*k+:8]),
        .ing_agc_gain     ({16 * NUM_CARRIERS{1'b0}}),
        .mf_applied_valid (applied_valid[6*k+1]),
        .mf_applied_slot  (applied_slot[18*k+3+:SLOT_W]),
        .mf_active_set    ({3 * NUM_CARRIERS{1'b0}}),
        .mf_coef_rd_data  (16'd0),
        .itp_applied_valid(applied_valid[6*k+2]),
        .itp_applied_slot (applied_slot[18*k+6+:SLOT_W]),
        .ted_applied_valid(applied_valid[6*k+3]),
        .ted_applied_slot (applied_slot[18*k+9+:SLOT_W]),
        .ted_lock         ({NUM_CARRIERS{1'b0}}),
        .cpr_applied_valid(applied_valid[6*k+4]),
        .cpr_applied_slot (applied_slot[18*k+12+:SLOT_W]),
        .cpr_lock         ({NUM_CARRIERS{1'b0}}),
        .cpr_acquiring    ({NUM_CARRIERS{1'b0}}),
        .cpr_freq         ({32 * NUM_CARRIERS{1'b0}}),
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
        .dmp_esn0         ({16 * NUM_CARRIERS{1'b0}}),
        .ctx_shadow_cfg   (shadow_cfg[k]),
        .ctx_shadow_step  (shadow_step[k]),
        .ctx_shadow_tloop (shadow_tloop[k]),
        .ctx_shadow_tpull (shadow_tpull[k]),
        .ctx_shadow_cloop (shadow_cloop[k]),
        .ctx_shadow_cacq  (shadow_cacq[k]),
        .ctx_shadow_ring  (shadow_ring[k]),
        .ctx_shadow_apsk  (shadow_apsk[k]),
        .ctx_pending      (pending[k]),
        .ctx_direct_apply (direct_apply[k]),
        .ctx_align_hold   (),
        .ctx_resync       (),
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

  // shared carrier's stimulus is equal in both copies, the other carrier's is free
  wire [SLOT_W-1:0] slot_first = dmp_slot[0+:SLOT_W];
  wire [SLOT_W-1:0] slot_second = dmp_slot[SLOT_W+:SLOT_W];
  wire token_first = dmp_valid[0] && slot_first == SLOT_W'(shared);
  wire token_second = dmp_valid[1] && slot_second == SLOT_W'(shared);

  // the previous symbol token of each copy, for the spacing of one carrier's symbols
  reg [       COPIES-1:0] last_valid;
  reg [SLOT_W*COPIES-1:0] last_slot;

  always @(posedge clk) begin
    last_valid <= dmp_valid;
    last_slot  <= dmp_slot;
  end

  always @* begin
    for (int k = 0; k < COPIES; k++) begin
      // symbols of one carrier are at least 2N cycles apart, and the unit's
      // write word needs two, so only back-to-back symbols of a carrier are excluded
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

    assume (token_first == token_second);
    if (token_first) assume (dmp_apply[0] == dmp_apply[1] && dmp_data[31:0] == dmp_data[63:32]);
    for (int r = 0; r < NUM_REPORTS; r++) begin
      assume ((applied_valid[r] && applied_slot[3*r+:SLOT_W] == SLOT_W'(shared))
              == (applied_valid[6+r] && applied_slot[18+3*r+:SLOT_W] == SLOT_W'(shared)));
    end
    assume ((ing_gap_valid[0] && ing_gap_slot[0+:SLOT_W] == SLOT_W'(shared))
            == (ing_gap_valid[1] && ing_gap_slot[SLOT_W+:SLOT_W] == SLOT_W'(shared)));
    assume (ing_active_enable[shared] == ing_active_enable[8+shared]);

`ifdef QUIET_BUS
    assume (!apb_request);
`endif

    // two carriers live, no ring-ratio computation
    if (apb_request && apb_write && commit_addr) assume (apb_data[NUM_CARRIERS-1:LIVE] == '0);
    if (apb_request && apb_write && apb_addr >= PZL_CARRIER_BASE && apb_addr < 16'h1000) begin
      assume (apb_addr[5:2] != PZL_CREG_RING[5:2]);
      if (other_block) assume (other_offset[5:2] != PZL_CREG_RING[5:2]);
    end
  end

  // beats of the shared carrier with the tracked sequence number
  reg        seen          [COPIES];
  reg [63:0] tracked_beat  [COPIES];

  initial begin
    for (int k = 0; k < COPIES; k++) seen[k] = 1'b0;
  end

  wire [COPIES-1:0] tracked;

  for (genvar k = 0; k < COPIES; k++) begin : g_track
    wire [63:0] beat = m_axis_tdata[64*k+:64];
    assign tracked[k] = m_axis_tvalid[k] && m_axis_tready[k]
                        && beat[PZL_BEAT_CARRIER_LSB+:SLOT_W] == SLOT_W'(shared)
                        && beat[PZL_BEAT_SEQ_LSB+:PZL_SEQ_W] == track_seq;

    always @(posedge clk) begin
      if (checking && tracked[k]) begin
        seen[k]         <= 1'b1;
        tracked_beat[k] <= beat;
      end
    end
  end

  // drop flags depend on the sink and the shared arbitration, so they are compared without backpressure only
  wire [63:0] compare_mask = backpressure ? ~(64'd1 << PZL_BEAT_DROP_BIT) : ~64'd0;
  wire [63:0] first_beat = tracked[0] ? m_axis_tdata[63:0] : tracked_beat[0];
  wire [63:0] second_beat = tracked[1] ? m_axis_tdata[127:64] : tracked_beat[1];

  always @* begin
    if (checking) begin
`ifdef CHECK_ISO_BEATS
      if ((tracked[0] || seen[0]) && (tracked[1] || seen[1])) begin
        pzl_formal_iso_beats: assert (((first_beat ^ second_beat) & compare_mask) == 64'd0);
      end
`endif
`ifdef CHECK_ISO_CONFIG
      pzl_formal_iso_config: assert (pready[0] == pready[1] && globals[0] == globals[1]
          && shadow_cfg[0][32*shared+:32] == shadow_cfg[1][32*shared+:32]
          && shadow_step[0][32*shared+:32] == shadow_step[1][32*shared+:32]
          && shadow_tloop[0][32*shared+:32] == shadow_tloop[1][32*shared+:32]
          && shadow_tpull[0][24*shared+:24] == shadow_tpull[1][24*shared+:24]
          && shadow_cloop[0][32*shared+:32] == shadow_cloop[1][32*shared+:32]
          && shadow_cacq[0][32*shared+:32] == shadow_cacq[1][32*shared+:32]
          && shadow_ring[0][11*shared+:11] == shadow_ring[1][11*shared+:11]
          && shadow_apsk[0][48*shared+:48] == shadow_apsk[1][48*shared+:48]
          && pending[0][shared] == pending[1][shared]
          && direct_apply[0][shared] == direct_apply[1][shared]);
`endif
`ifdef COVER
      pzl_formal_cover_iso_both: cover (seen[0] && seen[1]);
      pzl_formal_cover_iso_other: cover (tracked[0] && m_axis_tvalid[1]
          && m_axis_tdata[64+PZL_BEAT_CARRIER_LSB+:SLOT_W] == SLOT_W'(other));
`endif
    end
  end

endmodule
