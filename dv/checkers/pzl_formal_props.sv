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
    input wire                            drop_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] drop_slot,
    input wire                            ing_idle,
    input wire [   32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input wire [   32*NUM_CARRIERS-1:0] ctx_shadow_step,
    input wire [   32*NUM_CARRIERS-1:0] ctx_shadow_tloop,
    input wire [   24*NUM_CARRIERS-1:0] ctx_shadow_tpull,
    input wire [   32*NUM_CARRIERS-1:0] ctx_shadow_cloop,
    input wire [   32*NUM_CARRIERS-1:0] ctx_shadow_cacq,
    input wire [   11*NUM_CARRIERS-1:0] ctx_shadow_ring,
    input wire [   48*NUM_CARRIERS-1:0] ctx_shadow_apsk,
    input wire [      NUM_CARRIERS-1:0] ctx_pending,
    input wire [      NUM_CARRIERS-1:0] ctx_mark_pending,
    input wire [      NUM_CARRIERS-1:0] ctx_direct_apply
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam NUM_REPORTS = 6;
  localparam [15:0] COMMIT_ADDR = PZL_REG_COMMIT;
  localparam [15:0] COUNT_MAX = 16'hFFFF;
  localparam HELD_MAX = PZL_FIFO_DEPTH + PZL_CTX_QUEUE_DEPTH;
  localparam HELD_AW = $clog2(HELD_MAX + 1);
  localparam HELD_SLOTS = 1 << HELD_AW;
  localparam LOAD_CYCLES = 2 * NUM_CARRIERS;
  localparam SHADOW_W = 32 + 32 + 32 + 24 + 32 + 32 + 11 + 48;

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

  // pipeline empty, counted from ing_idle
  logic [8:0] idle_run;
  wire        pipeline_empty = idle_run >= 9'(PZL_DRAIN_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_run <= '0;
    else if (!ing_idle) idle_run <= '0;
    else if (!pipeline_empty) idle_run <= idle_run + 1'b1;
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
    logic                 staged;
    logic [PZL_SEQ_W-1:0] staged_seq;
    logic                 staged_tracked;
    logic                 dropped;
    logic [         15:0] reported;
    logic                 drops_cleared;
    logic [PZL_SEQ_W-1:0] held_seq     [HELD_SLOTS];
    logic                 held_drop    [HELD_SLOTS];
    logic                 held_tracked [HELD_SLOTS];
    logic [  HELD_AW-1:0] held_in;
    logic [  HELD_AW-1:0] held_out;
    logic                 tracking;
    logic [         31:0] track_word;
    logic                 enabled;
    logic [          7:0] drain;
    logic [          6:0] reports;
    logic                 fifo_report;
    logic                 pending;
    logic                 applied;
    logic [          1:0] age;
    logic [          6:0] load;
    logic                 last_pending;
    logic [ SHADOW_W-1:0] last_shadow;

    wire                  token_tracked = token && !tracking;
    wire                  drop_here = drop_valid && drop_slot == SLOT_W'(c);
    wire                  kept = staged && !drop_here;
    wire                  carrier_beat = beat && beat_carrier == SLOT_W'(c);
    wire [   HELD_AW-1:0] held = held_in - held_out;
    wire                  idle = !enabled && drain == 8'd0;
    wire [           6:0] report_set = reports | {fifo_report, report_hit};
    wire                  accepted = commit_write && pwdata[c] && !pending;
    wire                  disable_report = report_hit[0] && pending && !shadow_enable;
    wire                  expect_direct = pending && age == 2'd2 && !applied && (idle || pipeline_empty);
    wire                  expect_mark = pending && !applied && !expect_direct;
    wire                  marked_done = expect_mark && shadow_enable && report_set == 7'h7F;
    wire                  pending_clear = load == 7'd1 || marked_done;
    wire [ SHADOW_W-1:0]  shadow = {
      ctx_shadow_cfg[32*c+:32], ctx_shadow_step[32*c+:32], ctx_shadow_tloop[32*c+:32], ctx_shadow_tpull[24*c+:24],
      ctx_shadow_cloop[32*c+:32], ctx_shadow_cacq[32*c+:32], ctx_shadow_ring[11*c+:11], ctx_shadow_apsk[48*c+:48]
    };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written        <= '0;
        staged         <= 1'b0;
        staged_seq     <= '0;
        staged_tracked <= 1'b0;
        dropped        <= 1'b0;
        reported       <= '0;
        drops_cleared  <= 1'b0;
        held_in        <= '0;
        held_out       <= '0;
        tracking       <= 1'b0;
        track_word     <= '0;
        enabled        <= 1'b0;
        drain          <= '0;
        reports        <= '0;
        fifo_report    <= 1'b0;
        pending        <= 1'b0;
        applied        <= 1'b0;
        age            <= '0;
        load           <= '0;
        last_pending   <= 1'b0;
        last_shadow    <= '0;
      end else begin
        // every symbol takes the next number, and at the fifo write it is kept unless dropped
        if (token) begin
          written    <= written + 1'b1;
          staged_seq <= written;
        end
        staged         <= token;
        staged_tracked <= token_tracked;
        if (drop_here) dropped <= 1'b1;
        else if (kept) dropped <= 1'b0;
        if (drop_here && reported != COUNT_MAX) reported <= reported + 1'b1;
        if (drops_access && pwrite && carrier_index == SLOT_W'(c)) drops_cleared <= 1'b1;

        // kept symbols in delivery order
        if (kept) begin
          held_seq[held_in]     <= staged_seq;
          held_drop[held_in]    <= dropped;
          held_tracked[held_in] <= staged_tracked;
          held_in               <= held_in + 1'b1;
        end
        if (carrier_beat) held_out <= held_out + 1'b1;

        // one symbol followed at a time from its token to its beat or its drop
        if (token_tracked) begin
          tracking   <= 1'b1;
          track_word <= dmp_word;
        end else if ((carrier_beat && held_tracked[held_out]) || (drop_here && staged_tracked)) begin
          tracking <= 1'b0;
        end

        // commit, direct apply and the row load that follows it
        if (accepted) begin
          pending <= 1'b1;
          age     <= 2'd1;
        end else if (pending) begin
          if (age != 2'd2) age <= age + 1'b1;
          if (expect_direct) begin
            applied <= 1'b1;
            load    <= 7'(LOAD_CYCLES);
          end else if (load != 7'd0) begin
            load <= load - 1'b1;
          end
          if (pending_clear) begin
            pending <= 1'b0;
            applied <= 1'b0;
            load    <= '0;
          end
        end

        // enabled flag and drain timer
        if (drain != 8'd0) drain <= drain - 1'b1;
        if (expect_direct) begin
          enabled <= shadow_enable;
          drain   <= 8'd0;
        end else if (disable_report) begin
          enabled <= 1'b0;
          drain   <= 8'(PZL_DRAIN_CYCLES - 3);
        end

        // report set of the pending commit
        fifo_report <= token && dmp_apply;
        reports     <= pending && !pending_clear ? report_set : 7'd0;

        last_pending <= ctx_pending[c];
        last_shadow  <= shadow;
      end
    end

    pzl_formal_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        carrier_beat |-> held != '0 && beat_seq == held_seq[held_out]);

    pzl_formal_fifo_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && beat_carrier == SLOT_W'(c) |-> held != '0 && beat_seq == held_seq[held_out]);

    pzl_formal_drop_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        carrier_beat |-> beat_drop == held_drop[held_out]);

    pzl_formal_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        held <= HELD_AW'(HELD_MAX));

    // a counter clear ends the comparison for the carrier
    pzl_formal_drop_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        drops_access && !pwrite && !pslverr && carrier_index == SLOT_W'(c) && !drops_cleared
        |-> prdata[15:0] == reported);

    pzl_formal_content :
    assert property (@(posedge clk) disable iff (!rst_n)
        carrier_beat && held_tracked[held_out] |-> m_axis_tdata[31:0] == track_word);

    pzl_formal_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && sink_always_ready && beat_carrier == SLOT_W'(c) |-> !beat_drop);

    pzl_formal_direct_apply :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_direct_apply[c] == expect_direct);

    pzl_formal_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_pending[c] == pending);

    pzl_formal_mark_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_mark_pending[c] == expect_mark);

    pzl_formal_shadow_lock :
    assert property (@(posedge clk) disable iff (!rst_n)
        last_pending |-> shadow == last_shadow);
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
    .drop_valid       (ctx_drop_valid),
    .drop_slot        (ctx_drop_slot),
    .ing_idle         (ing_idle),
    .ctx_shadow_cfg   (ctx_shadow_cfg),
    .ctx_shadow_step  (ctx_shadow_step),
    .ctx_shadow_tloop (ctx_shadow_tloop),
    .ctx_shadow_tpull (ctx_shadow_tpull),
    .ctx_shadow_cloop (ctx_shadow_cloop),
    .ctx_shadow_cacq  (ctx_shadow_cacq),
    .ctx_shadow_ring  (ctx_shadow_ring),
    .ctx_shadow_apsk  (ctx_shadow_apsk),
    .ctx_pending      (ctx_pending),
    .ctx_mark_pending (ctx_mark_pending),
    .ctx_direct_apply (ctx_direct_apply)
);

module pzl_formal_ingress_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            process,
    input wire [$clog2(NUM_CARRIERS)-1:0] process_slot,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot,
    input wire                            count_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] count_read_slot,
    input wire                            count_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] count_write_slot,
    input wire                            carrier_on_s1,
    input wire                            token_s1,
    input wire [$clog2(NUM_CARRIERS)-1:0] slot_s1
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam [6:0] SINCE_MAX = 7'h7F;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic [6:0] since;
    logic [6:0] since_token;
    logic       owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since       <= SINCE_MAX;
        since_token <= SINCE_MAX;
        owed        <= 1'b0;
      end else begin
        if (process && process_slot == SLOT_W'(c)) since <= 7'd1;
        else if (since != SINCE_MAX) since <= since + 1'b1;

        if (token && token_slot == SLOT_W'(c)) since_token <= 7'd1;
        else if (since_token != SINCE_MAX) since_token <= since_token + 1'b1;

        if (count_read && count_read_slot == SLOT_W'(c)) owed <= 1'b1;
        else if (count_write && count_write_slot == SLOT_W'(c)) owed <= 1'b0;
        else if (carrier_on_s1 && !token_s1 && slot_s1 == SLOT_W'(c)) owed <= 1'b0;
      end
    end

    pzl_formal_ing_slot_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        process && process_slot == SLOT_W'(c) |-> since >= 7'(NUM_CARRIERS));

    pzl_formal_ing_token_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        token && token_slot == SLOT_W'(c) |-> since_token >= 7'(NUM_CARRIERS));

    pzl_formal_ing_count_rmw :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_read && count_read_slot == SLOT_W'(c) |-> !owed);
  end

endmodule

bind pzl_ingress pzl_formal_ingress_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_ingress_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .process         (ing_process_s0),
    .process_slot    (ing_slot_s0),
    .token           (ing_valid),
    .token_slot      (ing_slot),
    .count_read      (u_count.rd_en),
    .count_read_slot (u_count.rd_addr),
    .count_write     (u_count.wr_en),
    .count_write_slot(u_count.wr_addr),
    .carrier_on_s1   (ing_carrier_on_s1),
    .token_s1        (ing_token_s1),
    .slot_s1         (ing_slot_s1)
);

module pzl_formal_mf_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            history_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] history_read_slot,
    input wire                            history_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] history_write_slot,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam [6:0] SINCE_MAX = 7'h7F;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic [6:0] since_token;
    logic       owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_token <= SINCE_MAX;
        owed        <= 1'b0;
      end else begin
        if (token && token_slot == SLOT_W'(c)) since_token <= 7'd1;
        else if (since_token != SINCE_MAX) since_token <= since_token + 1'b1;

        if (history_read && history_read_slot == SLOT_W'(c)) owed <= 1'b1;
        else if (history_write && history_write_slot == SLOT_W'(c)) owed <= 1'b0;
      end
    end

    pzl_formal_mf_history_rmw :
    assert property (@(posedge clk) disable iff (!rst_n)
        history_read && history_read_slot == SLOT_W'(c) |-> !owed);

    pzl_formal_mf_token_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        token && token_slot == SLOT_W'(c) |-> since_token >= 7'(NUM_CARRIERS));
  end

endmodule

bind pzl_mf pzl_formal_mf_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_mf_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .history_read      (u_history.rd_en),
    .history_read_slot (u_history.rd_addr),
    .history_write     (u_history.wr_en),
    .history_write_slot(u_history.wr_addr),
    .token             (mf_valid),
    .token_slot        (mf_slot)
);

module pzl_formal_egress_props #(
    parameter NUM_CARRIERS = 32,
    parameter FIFO_DEPTH   = 16,
    parameter SEQ_WIDTH    = 16
) (
    input wire                                               clk,
    input wire                                               rst_n,
    input wire                                               dmp_valid,
    input wire [                   $clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input wire                                               drop_valid,
    input wire [                   $clog2(NUM_CARRIERS)-1:0] drop_slot,
    input wire                                               fifo_write,
    input wire [$clog2(NUM_CARRIERS)+$clog2(FIFO_DEPTH)-1:0] fifo_write_address,
    input wire [                             SEQ_WIDTH+32:0] fifo_write_data,
    input wire                                               fifo_read,
    input wire [$clog2(NUM_CARRIERS)+$clog2(FIFO_DEPTH)-1:0] fifo_read_address
);

  `include "pzl_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam FIFO_AW = $clog2(FIFO_DEPTH);
  localparam COUNT_W = FIFO_AW + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = FIFO_DEPTH;

  wire [   SLOT_W-1:0] write_carrier = fifo_write_address[FIFO_AW+:SLOT_W];
  wire [  FIFO_AW-1:0] write_row = fifo_write_address[FIFO_AW-1:0];
  wire [SEQ_WIDTH-1:0] write_seq = fifo_write_data[32+:SEQ_WIDTH];
  wire                 write_drop = fifo_write_data[SEQ_WIDTH+32];
  wire [   SLOT_W-1:0] read_carrier = fifo_read_address[FIFO_AW+:SLOT_W];
  wire [  FIFO_AW-1:0] read_row = fifo_read_address[FIFO_AW-1:0];

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic [SEQ_WIDTH-1:0] written;
    logic                 staged;
    logic [  COUNT_W-1:0] stores;
    logic [  COUNT_W-1:0] fetches;
    logic                 dropped;

    wire drop_here = drop_valid && drop_slot == SLOT_W'(c);
    wire write_here = fifo_write && write_carrier == SLOT_W'(c);
    wire read_here = fifo_read && read_carrier == SLOT_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written <= '0;
        staged  <= 1'b0;
        stores  <= '0;
        fetches <= '0;
        dropped <= 1'b0;
      end else begin
        if (dmp_valid && dmp_slot == SLOT_W'(c)) written <= written + 1'b1;
        staged <= dmp_valid && dmp_slot == SLOT_W'(c);
        if (write_here) stores <= stores + 1'b1;
        if (read_here) fetches <= fetches + 1'b1;
        if (drop_here) dropped <= 1'b1;
        else if (write_here) dropped <= 1'b0;
      end
    end

    // the symbol at the fifo write is either stored or reported as a drop
    pzl_formal_drop_events :
    assert property (@(posedge clk) disable iff (!rst_n)
        staged || drop_here || write_here |-> staged && drop_here != write_here);

    // a stored symbol carries the number of symbols of its carrier written before it
    pzl_formal_egress_numbering :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_here |-> write_seq == SEQ_WIDTH'(written - 1'b1));

    pzl_formal_egress_drop_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_here |-> write_drop == dropped);

    pzl_formal_egress_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_here |-> COUNT_W'(stores - fetches) < COUNT_FULL && write_row == stores[FIFO_AW-1:0]);

    pzl_formal_egress_no_overread :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_here |-> fetches != stores && read_row == fetches[FIFO_AW-1:0]);
  end

endmodule

bind pzl_ctx_egress pzl_formal_egress_props #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .FIFO_DEPTH  (FIFO_DEPTH),
    .SEQ_WIDTH   (SEQ_WIDTH)
) u_pzl_formal_egress_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .dmp_valid         (dmp_valid),
    .dmp_slot          (dmp_slot),
    .drop_valid        (ctx_drop_valid),
    .drop_slot         (ctx_drop_slot),
    .fifo_write        (u_fifo_ram.wr_en),
    .fifo_write_address(u_fifo_ram.wr_addr),
    .fifo_write_data   (u_fifo_ram.wr_data),
    .fifo_read         (u_fifo_ram.rd_en),
    .fifo_read_address (u_fifo_ram.rd_addr)
);

module pzl_formal_rmw_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            read,
    input wire [$clog2(NUM_CARRIERS)-1:0] read_slot,
    input wire                            write,
    input wire [$clog2(NUM_CARRIERS)-1:0] write_slot,
    output wire [NUM_CARRIERS-1:0]        clash
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed <= 1'b0;
      end else if (read && read_slot == SLOT_W'(c)) begin
        owed <= 1'b1;
      end else if (write && write_slot == SLOT_W'(c)) begin
        owed <= 1'b0;
      end
    end

    assign clash[c] = read && read_slot == SLOT_W'(c) && owed;
  end

endmodule

module pzl_formal_spacing_props #(
    parameter NUM_CARRIERS = 32,
    parameter SPACING = 2 * NUM_CARRIERS
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot,
    output wire [NUM_CARRIERS-1:0]        close
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam [7:0] SINCE_MAX = 8'hFF;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic [7:0] since_token;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_token <= SINCE_MAX;
      end else if (token && token_slot == SLOT_W'(c)) begin
        since_token <= 8'd1;
      end else if (since_token != SINCE_MAX) begin
        since_token <= since_token + 1'b1;
      end
    end

    assign close[c] = token && token_slot == SLOT_W'(c) && since_token < 8'(SPACING);
  end

endmodule

module pzl_formal_demap_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            average_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] average_read_slot,
    input wire                            average_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] average_write_slot,
    input wire                            amp_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] amp_read_slot,
    input wire                            amp_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] amp_write_slot,
    input wire                            scale_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] scale_read_slot,
    input wire                            scale_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] scale_write_slot,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot
);

  wire [NUM_CARRIERS-1:0] average_clash;
  wire [NUM_CARRIERS-1:0] amp_clash;
  wire [NUM_CARRIERS-1:0] scale_clash;
  wire [NUM_CARRIERS-1:0] token_close;

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_average (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (average_read),
      .read_slot (average_read_slot),
      .write     (average_write),
      .write_slot(average_write_slot),
      .clash     (average_clash)
  );

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_amp (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (amp_read),
      .read_slot (amp_read_slot),
      .write     (amp_write),
      .write_slot(amp_write_slot),
      .clash     (amp_clash)
  );

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (scale_read),
      .read_slot (scale_read_slot),
      .write     (scale_write),
      .write_slot(scale_write_slot),
      .clash     (scale_clash)
  );

  pzl_formal_spacing_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_token (
      .clk       (clk),
      .rst_n     (rst_n),
      .token     (token),
      .token_slot(token_slot),
      .close     (token_close)
  );

  pzl_formal_dmp_average_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) average_clash == '0);

  pzl_formal_dmp_amp_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) amp_clash == '0);

  pzl_formal_dmp_scale_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) scale_clash == '0);

  pzl_formal_dmp_token_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) token_close == '0);

endmodule

bind pzl_demap pzl_formal_demap_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_demap_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .average_read      (u_avg.u_average_ram.rd_en),
    .average_read_slot (u_avg.u_average_ram.rd_addr),
    .average_write     (u_avg.u_average_ram.wr_en),
    .average_write_slot(u_avg.u_average_ram.wr_addr),
    .amp_read          (u_est.u_amp_ram.rd_en),
    .amp_read_slot     (u_est.u_amp_ram.rd_addr),
    .amp_write         (u_est.u_amp_ram.wr_en),
    .amp_write_slot    (u_est.u_amp_ram.wr_addr),
    .scale_read        (u_est.u_scale_ram.rd_en),
    .scale_read_slot   (u_est.u_scale_ram.rd_addr),
    .scale_write       (u_est.u_scale_ram.wr_en),
    .scale_write_slot  (u_est.u_scale_ram.wr_addr),
    .token             (dmp_valid),
    .token_slot        (dmp_slot)
);

module pzl_formal_cpr_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            context_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] context_read_slot,
    input wire                            context_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] context_write_slot,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot
);

  wire [NUM_CARRIERS-1:0] context_clash;
  wire [NUM_CARRIERS-1:0] token_close;

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_context (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (context_read),
      .read_slot (context_read_slot),
      .write     (context_write),
      .write_slot(context_write_slot),
      .clash     (context_clash)
  );

  pzl_formal_spacing_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_token (
      .clk       (clk),
      .rst_n     (rst_n),
      .token     (token),
      .token_slot(token_slot),
      .close     (token_close)
  );

  pzl_formal_cpr_context_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) context_clash == '0);

  pzl_formal_cpr_token_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) token_close == '0);

endmodule

bind pzl_cpr pzl_formal_cpr_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_cpr_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .context_read      (u_loop.u_context.rd_en),
    .context_read_slot (u_loop.u_context.rd_addr),
    .context_write     (u_loop.u_context.wr_en),
    .context_write_slot(u_loop.u_context.wr_addr),
    .token             (cpr_valid),
    .token_slot        (cpr_slot)
);

module pzl_formal_itp_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            context_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] context_read_slot,
    input wire                            context_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] context_write_slot,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot
);

  wire [NUM_CARRIERS-1:0] context_clash;
  wire [NUM_CARRIERS-1:0] token_close;

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_context (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (context_read),
      .read_slot (context_read_slot),
      .write     (context_write),
      .write_slot(context_write_slot),
      .clash     (context_clash)
  );

  // interpolated samples keep the sample-path spacing
  pzl_formal_spacing_props #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SPACING     (NUM_CARRIERS)
  ) u_token (
      .clk       (clk),
      .rst_n     (rst_n),
      .token     (token),
      .token_slot(token_slot),
      .close     (token_close)
  );

  pzl_formal_itp_context_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) context_clash == '0);

  pzl_formal_itp_token_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) token_close == '0);

endmodule

bind pzl_interp pzl_formal_itp_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_itp_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .context_read      (u_context.rd_en),
    .context_read_slot (u_context.rd_addr),
    .context_write     (u_context.wr_en),
    .context_write_slot(u_context.wr_addr),
    .token             (itp_valid),
    .token_slot        (itp_slot)
);

module pzl_formal_ted_props #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            sample,
    input wire [$clog2(NUM_CARRIERS)-1:0] sample_slot,
    input wire                            sample_ontime,
    input wire                            mid_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] mid_read_slot,
    input wire                            mid_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] mid_write_slot,
    input wire                            lock_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] lock_read_slot,
    input wire                            lock_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] lock_write_slot,
    input wire                            prev_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] prev_read_slot,
    input wire                            prev_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] prev_write_slot,
    input wire                            known_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] known_read_slot,
    input wire [NUM_CARRIERS-1:0]         known_set,
    input wire                            integ_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] integ_read_slot,
    input wire                            integ_write,
    input wire [$clog2(NUM_CARRIERS)-1:0] integ_write_slot,
    input wire                            tlock_read,
    input wire [$clog2(NUM_CARRIERS)-1:0] tlock_read_slot,
    input wire [NUM_CARRIERS-1:0]         tlock_write,
    input wire                            token,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot,
    input wire                            corr,
    input wire [$clog2(NUM_CARRIERS)-1:0] corr_slot
);

  localparam SLOT_W = $clog2(NUM_CARRIERS);

  wire [NUM_CARRIERS-1:0] mid_clash;
  wire [NUM_CARRIERS-1:0] lock_clash;
  wire [NUM_CARRIERS-1:0] prev_clash;
  wire [NUM_CARRIERS-1:0] known_clash;
  wire [NUM_CARRIERS-1:0] integ_clash;
  wire [NUM_CARRIERS-1:0] tlock_clash;
  wire [NUM_CARRIERS-1:0] token_close;
  wire [NUM_CARRIERS-1:0] corr_close;

  // a mid interpolant owes its write from its itp_valid on
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_mid
    logic owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed <= 1'b0;
      end else if (sample && !sample_ontime && sample_slot == SLOT_W'(c)) begin
        owed <= 1'b1;
      end else if (mid_write && mid_write_slot == SLOT_W'(c)) begin
        owed <= 1'b0;
      end
    end

    assign mid_clash[c] = mid_read && mid_read_slot == SLOT_W'(c) && owed;
  end

  // the valid bits of PREV and the lock bits are flop rows written by a one-hot select
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_bits
    logic known_owed;
    logic tlock_owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_owed <= 1'b0;
        tlock_owed <= 1'b0;
      end else begin
        if (known_read && known_read_slot == SLOT_W'(c)) known_owed <= 1'b1;
        else if (known_set[c]) known_owed <= 1'b0;

        if (tlock_read && tlock_read_slot == SLOT_W'(c)) tlock_owed <= 1'b1;
        else if (tlock_write[c]) tlock_owed <= 1'b0;
      end
    end

    assign known_clash[c] = known_read && known_read_slot == SLOT_W'(c) && known_owed;
    assign tlock_clash[c] = tlock_read && tlock_read_slot == SLOT_W'(c) && tlock_owed;
  end

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (lock_read),
      .read_slot (lock_read_slot),
      .write     (lock_write),
      .write_slot(lock_write_slot),
      .clash     (lock_clash)
  );

  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_prev (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (prev_read),
      .read_slot (prev_read_slot),
      .write     (prev_write),
      .write_slot(prev_write_slot),
      .clash     (prev_clash)
  );


  pzl_formal_rmw_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_integ (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (integ_read),
      .read_slot (integ_read_slot),
      .write     (integ_write),
      .write_slot(integ_write_slot),
      .clash     (integ_clash)
  );


  pzl_formal_spacing_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_token (
      .clk       (clk),
      .rst_n     (rst_n),
      .token     (token),
      .token_slot(token_slot),
      .close     (token_close)
  );

  pzl_formal_spacing_props #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .token     (corr),
      .token_slot(corr_slot),
      .close     (corr_close)
  );

  pzl_formal_ted_mid_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) mid_clash == '0);

  pzl_formal_ted_lock_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) lock_clash == '0);

  pzl_formal_ted_prev_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) prev_clash == '0);

  pzl_formal_ted_known_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) known_clash == '0);

  pzl_formal_ted_integ_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) integ_clash == '0);

  pzl_formal_ted_tlock_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) tlock_clash == '0);

  pzl_formal_ted_token_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) token_close == '0);

  pzl_formal_ted_corr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) corr_close == '0);

endmodule

bind pzl_ted pzl_formal_ted_props #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_formal_ted_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .sample          (itp_valid),
    .sample_slot     (itp_slot),
    .sample_ontime   (itp_ontime),
    .mid_read        (u_entry.u_mid_ram.rd_en),
    .mid_read_slot   (u_entry.u_mid_ram.rd_addr),
    .mid_write       (u_entry.u_mid_ram.wr_en),
    .mid_write_slot  (u_entry.u_mid_ram.wr_addr),
    .lock_read       (u_lock.u_lock_ram.rd_en),
    .lock_read_slot  (u_lock.u_lock_ram.rd_addr),
    .lock_write      (u_lock.u_lock_ram.wr_en),
    .lock_write_slot (u_lock.u_lock_ram.wr_addr),
    .prev_read       (u_detect.u_prev_ram.rd_en),
    .prev_read_slot  (u_detect.u_prev_ram.rd_addr),
    .prev_write      (u_detect.u_prev_ram.wr_en),
    .prev_write_slot (u_detect.u_prev_ram.wr_addr),
    .known_read      (valid_s20),
    .known_read_slot (slot_s20),
    .known_set       (u_detect.prev_set_s21),
    .integ_read      (u_loop.u_integ_ram.rd_en),
    .integ_read_slot (u_loop.u_integ_ram.rd_addr),
    .integ_write     (u_loop.u_integ_ram.wr_en),
    .integ_write_slot(u_loop.u_integ_ram.wr_addr),
    .tlock_read      (u_lock.valid_s7),
    .tlock_read_slot (u_lock.slot_s7),
    .tlock_write     (u_lock.slot_select_s10),
    .token           (ted_valid),
    .token_slot      (ted_slot),
    .corr            (ted_corr_valid),
    .corr_slot       (ted_corr_slot)
);
