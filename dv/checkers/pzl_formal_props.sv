module pzl_formal_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            psel,
    input wire                            penable,
    input wire                            pwrite,
    input wire [                    15:0] paddr,
    input wire [                     3:0] pstrb,
    input wire [                    31:0] pwdata,
    input wire [                    31:0] prdata,
    input wire                            pready,
    input wire                            pslverr,
    input wire                            m_axis_tvalid,
    input wire                            m_axis_tready,
    input wire [                    63:0] m_axis_tdata,
    input wire                            ing_applied_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] ing_applied_slot,
    input wire                            mf_applied_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] mf_applied_slot,
    input wire                            itp_applied_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] itp_applied_slot,
    input wire                            ted_applied_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] ted_applied_slot,
    input wire                            cpr_applied_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] cpr_applied_slot,
    input wire                            dmp_applied_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] dmp_applied_slot,
    input wire                            dmp_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input wire                            dmp_apply,
    input wire [                    23:0] dmp_llr,
    input wire [                     3:0] dmp_hard,
    input wire [                     1:0] dmp_mod,
    input wire                            dmp_tlock,
    input wire                            dmp_clock,
    input wire [   32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input wire [      NUM_CARRIERS-1:0] ctx_pending,
    input wire [      NUM_CARRIERS-1:0] ctx_direct_apply
);

  `include "pzl_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam NUM_REPORTS = 6;
  localparam LOAD_LAG = 2 * NUM_CARRIERS;
  localparam [15:0] COMMIT_ADDR = PZL_REG_COMMIT;
  localparam [PZL_SEQ_W-1:0] SEQ_MAX = {PZL_SEQ_W{1'b1}};

  // apb
  wire              access = psel && penable && pready;
  wire              carrier_space = paddr >= PZL_CARRIER_BASE
                                    && 32'(paddr) < 32'(PZL_CARRIER_BASE) + PZL_CARRIER_STRIDE * NUM_CARRIERS;
  wire [      15:0] carrier_offset = paddr - PZL_CARRIER_BASE;
  wire [SLOT_W-1:0] carrier_index = carrier_offset[6+:SLOT_W];
  wire              drops_access = access && carrier_space && carrier_offset[5:2] == PZL_CREG_DROPS[5:2];
  wire              commit_write = access && pwrite && {paddr[15:2], 2'b00} == COMMIT_ADDR
                                   && pstrb == 4'hF;

  // beat fields
  wire [SLOT_W-1:0] beat_carrier = m_axis_tdata[PZL_BEAT_CARRIER_LSB+:SLOT_W];
  wire [PZL_SEQ_W-1:0] beat_seq = m_axis_tdata[PZL_BEAT_SEQ_LSB+:PZL_SEQ_W];
  wire              beat_drop = m_axis_tdata[PZL_BEAT_DROP_BIT];
  wire              beat = m_axis_tvalid && m_axis_tready;
  wire [      31:0] dmp_word = {dmp_clock, dmp_tlock, dmp_mod, dmp_hard, dmp_llr};

  // sink ready in every cycle since reset
  logic sink_always_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sink_always_ready <= 1'b1;
    else if (!m_axis_tready) sink_always_ready <= 1'b0;
  end

  // pipeline drained after the disable report, from the specification's idle rule
  wire [NUM_REPORTS*SLOT_W-1:0] report_slot = {
    dmp_applied_slot, cpr_applied_slot, ted_applied_slot, itp_applied_slot, mf_applied_slot, ing_applied_slot
  };
  wire [NUM_REPORTS-1:0] report_valid = {
    dmp_applied_valid, cpr_applied_valid, ted_applied_valid, itp_applied_valid, mf_applied_valid, ing_applied_valid
  };

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    wire token = dmp_valid && dmp_slot == SLOT_W'(c);
    wire shadow_enable = ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT];
    wire commit_accepted = commit_write && pwdata[c] && !ctx_pending[c];
    wire [NUM_REPORTS-1:0] report_hit;

    for (genvar r = 0; r < NUM_REPORTS; r++) begin : g_report
      assign report_hit[r] = report_valid[r] && report_slot[SLOT_W*r+:SLOT_W] == SLOT_W'(c);
    end

    logic [PZL_SEQ_W-1:0] written;
    logic [PZL_SEQ_W-1:0] next_out;
    logic [PZL_SEQ_W-1:0] lost_seen;
    logic                 drops_cleared;
    logic                 tracking;
    logic [PZL_SEQ_W-1:0] track_seq;
    logic [         31:0] track_word;
    logic                 enabled;
    logic [          7:0] drain;
    logic [          6:0] reports;
    logic                 fifo_report;
    logic [          8:0] disable_age;

    wire                  idle = !enabled && drain == 8'd0;
    wire [           6:0] report_set = reports | {fifo_report, report_hit};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written       <= '0;
        next_out      <= '0;
        lost_seen     <= '0;
        drops_cleared <= 1'b0;
        tracking      <= 1'b0;
        track_seq     <= '0;
        track_word    <= '0;
        enabled       <= 1'b0;
        drain         <= '0;
        reports       <= '0;
        fifo_report   <= 1'b0;
        disable_age   <= '0;
      end else begin
        // symbols written and delivered
        if (token) written <= written + 1'b1;
        if (beat && beat_carrier == SLOT_W'(c)) begin
          next_out  <= beat_seq + 1'b1;
          lost_seen <= (lost_seen == SEQ_MAX) ? lost_seen : lost_seen + (beat_seq - next_out);
        end
        if (drops_access && pwrite && carrier_index == SLOT_W'(c)) drops_cleared <= 1'b1;

        // one symbol followed at a time from its write to its beat
        if (tracking && beat && beat_carrier == SLOT_W'(c) && beat_seq - track_seq < 16'h8000) begin
          tracking <= 1'b0;
        end else if (!tracking && token) begin
          tracking   <= 1'b1;
          track_seq  <= written;
          track_word <= dmp_word;
        end

        // enabled flag and drain timer
        if (drain != 8'd0) drain <= drain - 1'b1;
        if (ctx_direct_apply[c]) begin
          enabled <= shadow_enable;
          drain   <= 8'd0;
        end else if (report_hit[0] && ctx_pending[c] && !shadow_enable) begin
          enabled <= 1'b0;
          drain   <= 8'(PZL_DRAIN_CYCLES - 3);
        end

        // report set of the pending commit
        fifo_report <= token && dmp_apply;
        reports     <= ctx_pending[c] ? report_set : 7'd0;

        // age of a disable from the ingress report of its last sample
        if (report_hit[0] && ctx_pending[c] && !shadow_enable) disable_age <= 9'd1;
        else if (disable_age != 9'd0 && ctx_pending[c]) disable_age <= disable_age + 1'b1;
        else disable_age <= 9'd0;
      end
    end

    wire carrier_beat = beat && beat_carrier == SLOT_W'(c);

    pzl_formal_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        carrier_beat |-> beat_seq - next_out < written - next_out);

    pzl_formal_fifo_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && beat_carrier == SLOT_W'(c) |-> beat_seq - next_out < written - next_out);

    pzl_formal_drop_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        carrier_beat |-> beat_drop == (beat_seq != next_out));

    // a counter clear or saturation ends the comparison for the carrier
    pzl_formal_drop_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        drops_access && !pwrite && !pslverr && carrier_index == SLOT_W'(c) && !drops_cleared
        && lost_seen != SEQ_MAX && written - next_out < 16'h8000
        |-> prdata[15:0] >= lost_seen && prdata[15:0] - lost_seen <= written - next_out);

    pzl_formal_content :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracking && carrier_beat && beat_seq == track_seq |-> m_axis_tdata[31:0] == track_word);

    pzl_formal_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && sink_always_ready && beat_carrier == SLOT_W'(c) |-> !beat_drop);

    pzl_formal_pending_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_accepted ##1 idle |-> ##(2 + LOAD_LAG) !ctx_pending[c]);

    pzl_formal_pending_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_pending[c] && shadow_enable && report_set == 7'h7F |=> !ctx_pending[c]);

    pzl_formal_pending_disable :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_pending[c] && disable_age != 9'd0 |-> disable_age <= 9'(PZL_DRAIN_CYCLES - 2 + LOAD_LAG));
  end

endmodule

bind pzl_ctx pzl_formal_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pstrb            (pstrb),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .ing_applied_valid(ing_applied_valid),
    .ing_applied_slot (ing_applied_slot),
    .mf_applied_valid (mf_applied_valid),
    .mf_applied_slot  (mf_applied_slot),
    .itp_applied_valid(itp_applied_valid),
    .itp_applied_slot (itp_applied_slot),
    .ted_applied_valid(ted_applied_valid),
    .ted_applied_slot (ted_applied_slot),
    .cpr_applied_valid(cpr_applied_valid),
    .cpr_applied_slot (cpr_applied_slot),
    .dmp_applied_valid(dmp_applied_valid),
    .dmp_applied_slot (dmp_applied_slot),
    .dmp_valid        (dmp_valid),
    .dmp_slot         (dmp_slot),
    .dmp_apply        (dmp_apply),
    .dmp_llr          (dmp_llr),
    .dmp_hard         (dmp_hard),
    .dmp_mod          (dmp_mod),
    .dmp_tlock        (dmp_tlock),
    .dmp_clock        (dmp_clock),
    .ctx_shadow_cfg   (ctx_shadow_cfg),
    .ctx_pending      (ctx_pending),
    .ctx_direct_apply (ctx_direct_apply)
);
