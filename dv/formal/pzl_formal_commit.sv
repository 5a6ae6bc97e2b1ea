module pzl_formal_commit (
    input wire        clk,
    input wire        commit_write,
    input wire [ 7:0] commit_data,
    input wire [ 7:0] shadow_enable,
    input wire [ 6:0] report_valid,
    input wire [20:0] report_slot,
    input wire        ing_idle
);

  `include "pzl_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam NUM_REPORTS = 7;
  localparam LOAD_CYCLES = 2 * NUM_CARRIERS;

  // reset in the first cycle only
  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // only the enable bit of CFG is read by the commit unit
  reg [32*NUM_CARRIERS-1:0] ctx_shadow_cfg;

  always @* begin
    ctx_shadow_cfg = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT] = shadow_enable[c];
  end

  wire [NUM_CARRIERS-1:0] ctx_pending;
  wire [NUM_CARRIERS-1:0] ctx_mark_pending;
  wire [NUM_CARRIERS-1:0] ctx_direct_apply;
  wire                    ctx_align_hold;
  wire [NUM_CARRIERS-1:0] ctx_carrier_idle;

  pzl_ctx_commit #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_commit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx_commit_write      (commit_write),
      .ctx_commit_data       (commit_data),
      .ctx_shadow_cfg        (ctx_shadow_cfg),
      .ing_applied_valid     (report_valid[0]),
      .ing_applied_slot      (report_slot[0+:SLOT_W]),
      .mf_applied_valid      (report_valid[1]),
      .mf_applied_slot       (report_slot[3+:SLOT_W]),
      .itp_applied_valid     (report_valid[2]),
      .itp_applied_slot      (report_slot[6+:SLOT_W]),
      .ted_applied_valid     (report_valid[3]),
      .ted_applied_slot      (report_slot[9+:SLOT_W]),
      .cpr_applied_valid     (report_valid[4]),
      .cpr_applied_slot      (report_slot[12+:SLOT_W]),
      .dmp_applied_valid     (report_valid[5]),
      .dmp_applied_slot      (report_slot[15+:SLOT_W]),
      .ctx_fifo_applied_valid(report_valid[6]),
      .ctx_fifo_applied_slot (report_slot[18+:SLOT_W]),
      .ing_idle              (ing_idle),
      .ctx_pending           (ctx_pending),
      .ctx_mark_pending      (ctx_mark_pending),
      .ctx_direct_apply      (ctx_direct_apply),
      .ctx_align_hold        (ctx_align_hold),
      .ctx_carrier_idle      (ctx_carrier_idle)
  );

  // pipeline empty, counted from ing_idle
  reg  [8:0] idle_run = 9'd0;
  wire       pipeline_empty = idle_run >= 9'(PZL_DRAIN_CYCLES);

  always @(posedge clk) begin
    if (!checking || !ing_idle) idle_run <= 9'd0;
    else if (!pipeline_empty) idle_run <= idle_run + 1'b1;
  end

`ifndef SPEC_ONLY
  always @* begin
    if (checking) begin
      pzl_formal_idle_state: assert (u_commit.idle_run_q == idle_run[7:0] && idle_run <= 9'(PZL_DRAIN_CYCLES));
    end
  end
`endif

  // previous cycle, for the shadow lock
  reg [NUM_CARRIERS-1:0] last_enable;
  reg [NUM_CARRIERS-1:0] last_pending;

  always @(posedge clk) begin
    last_enable  <= shadow_enable;
    last_pending <= ctx_pending;
  end

  // per-carrier model of the commit rules
  wire [NUM_CARRIERS-1:0] expect_direct;
  wire [NUM_CARRIERS-1:0] expect_mark;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_model
    reg                   pending = 1'b0;
    reg                   applied = 1'b0;
    reg                   enabled = 1'b0;
    reg [            1:0] age = 2'd0;
    reg [            5:0] load = 6'd0;
    reg [            7:0] drain = 8'd0;
    reg [NUM_REPORTS-1:0] reports = '0;
    reg                   drained = 1'b0;
    wire [NUM_REPORTS-1:0] report_hit;

    for (genvar r = 0; r < NUM_REPORTS; r++) begin : g_report
      assign report_hit[r] = report_valid[r] && report_slot[3*r+:SLOT_W] == SLOT_W'(c);
    end

    wire [NUM_REPORTS-1:0] report_set = reports | report_hit;
    wire idle = !enabled && drain == 8'd0;
    wire accepted = commit_write && commit_data[c] && !pending;
    wire disable_report = report_hit[0] && pending && !shadow_enable[c];
    wire marked_done = expect_mark[c] && shadow_enable[c] && report_set == '1;
    wire pending_clear = load == 6'd1 || marked_done;

    assign expect_direct[c] = pending && age == 2'd2 && !applied && (idle || pipeline_empty);
    assign expect_mark[c] = pending && !applied && !expect_direct[c];

    always @(posedge clk) begin
      if (checking) begin
        // a direct apply keeps the commit pending while the units load their rows
        if (accepted) begin
          pending <= 1'b1;
          age     <= 2'd1;
        end else if (pending) begin
          if (age != 2'd2) age <= age + 1'b1;
          if (expect_direct[c]) begin
            applied <= 1'b1;
            load    <= 6'(LOAD_CYCLES);
          end else if (load != 6'd0) begin
            load <= load - 1'b1;
          end
          if (pending_clear) begin
            pending <= 1'b0;
            applied <= 1'b0;
            load    <= 6'd0;
          end
        end

        reports <= pending && !pending_clear ? report_set : '0;
        if (disable_report) drained <= 1'b1;
        else if (expect_direct[c]) drained <= 1'b0;

        // enabled flag and drain timer
        if (drain != 8'd0) drain <= drain - 1'b1;
        if (expect_direct[c]) begin
          enabled <= shadow_enable[c];
          drain   <= 8'd0;
        end else if (disable_report) begin
          enabled <= 1'b0;
          drain   <= 8'(PZL_DRAIN_CYCLES - 3);
        end
      end
    end

    // environment
    always @* begin
      // a unit reports only while the carrier and the pipeline carry samples
      if (report_hit != '0) assume (!idle && !pipeline_empty);

      // shadow writes are refused while the commit is pending, checked by pzl_formal_shadow_lock
      if (checking && last_pending[c]) assume (shadow_enable[c] == last_enable[c]);

`ifdef COVER
      // one carrier for the witnesses
      if (c >= 1) assume (!commit_data[c] && report_hit == '0);
`ifdef COVER_LONG
      assume (report_valid[NUM_REPORTS-1:1] == '0);
`endif
`endif
    end

`ifndef SPEC_ONLY
    // state of the unit against the model, so that the proof closes by induction
    always @* begin
      if (checking) begin
        pzl_formal_commit_state: assert (u_commit.g_carrier[c].pending_q == pending
                                         && u_commit.g_carrier[c].load_q == load[4:0]
                                         && u_commit.g_carrier[c].report_q == reports
                                         && u_commit.g_carrier[c].enabled_q == enabled
                                         && u_commit.g_carrier[c].drain_q == drain);
        pzl_formal_model_state: assert (applied == (load != 6'd0) && load <= 6'(LOAD_CYCLES)
                                        && (!pending || age != 2'd0) && (pending || load == 6'd0)
                                        && (pending || reports == '0) && drain <= 8'(PZL_DRAIN_CYCLES - 3));
      end
    end
`endif

    always @* begin
      if (checking) begin
        pzl_formal_direct_apply: assert (ctx_direct_apply[c] == expect_direct[c]);
        pzl_formal_pending: assert (ctx_pending[c] == pending);
        pzl_formal_mark_pending: assert (ctx_mark_pending[c] == expect_mark[c]);
      end
    end

`ifdef COVER
    if (c == 0) begin : g_cover
      always @* begin
        if (checking) begin
`ifdef COVER_LONG
          pzl_formal_cover_drained: cover (ctx_direct_apply[c] && drained && !pipeline_empty);
          pzl_formal_cover_empty: cover (ctx_direct_apply[c] && !idle && pipeline_empty);
`else
          pzl_formal_cover_direct_idle: cover (ctx_direct_apply[c] && idle && !pipeline_empty);
          pzl_formal_cover_marked: cover (marked_done);
          pzl_formal_cover_load_clear: cover (pending && load == 6'd1);
`endif
        end
      end
    end
`endif
  end

endmodule
