`timescale 1ns / 1ps

// expectations are compared as 64-bit values
/* verilator lint_off WIDTHEXPAND */

module tb_pzl_ctx;

  parameter NUM_CARRIERS = 8;

  `include "pzl_defs.vh"
  `include "pzl_unit_defaults.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam DRAIN = PZL_DRAIN_CYCLES;
  localparam LOAD_LAG = 2 * NUM_CARRIERS;

  // ing_applied_valid follows the accepted sample by two cycles in pzl_ingress
  localparam ING_REPORT_LAT = 2;
  localparam [31:0] UNMAPPED_DATA = 32'hA5A5_5A5A;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // apb
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = 4'hF;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // output stream
  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b0;
  logic [63:0] m_axis_tdata;
  logic        irq;

  // unit inputs
  logic                        ing_gap_valid = 1'b0;
  logic [SLOT_W-1:0]           ing_gap_slot = '0;
  logic                        ing_slot_error = 1'b0;
  logic                        ing_aligned = 1'b0;
  logic                        ing_resync_busy = 1'b0;
  logic                        ing_idle = 1'b0;
  logic                        ing_applied_valid = 1'b0;
  logic [SLOT_W-1:0]           ing_applied_slot = '0;
  logic [NUM_CARRIERS-1:0]     ing_active_enable = '0;
  logic [16*NUM_CARRIERS-1:0]  ing_agc_gain = '0;
  logic                        mf_applied_valid = 1'b0;
  logic [SLOT_W-1:0]           mf_applied_slot = '0;
  logic [3*NUM_CARRIERS-1:0]   mf_active_set = '0;
  logic [15:0]                 mf_coef_rd_data;
  logic                        itp_applied_valid = 1'b0;
  logic [SLOT_W-1:0]           itp_applied_slot = '0;
  logic                        ted_applied_valid = 1'b0;
  logic [SLOT_W-1:0]           ted_applied_slot = '0;
  logic [NUM_CARRIERS-1:0]     ted_lock = '0;
  logic                        cpr_applied_valid = 1'b0;
  logic [SLOT_W-1:0]           cpr_applied_slot = '0;
  logic [NUM_CARRIERS-1:0]     cpr_lock = '0;
  logic [NUM_CARRIERS-1:0]     cpr_acquiring = '0;
  logic [32*NUM_CARRIERS-1:0]  cpr_freq = '0;
  logic                        dmp_valid = 1'b0;
  logic [SLOT_W-1:0]           dmp_slot = '0;
  logic                        dmp_apply = 1'b0;
  logic [23:0]                 dmp_llr = '0;
  logic [3:0]                  dmp_hard = '0;
  logic [1:0]                  dmp_mod = '0;
  logic                        dmp_tlock = 1'b0;
  logic                        dmp_clock = 1'b0;
  logic                        dmp_applied_valid = 1'b0;
  logic [SLOT_W-1:0]           dmp_applied_slot = '0;
  logic [16*NUM_CARRIERS-1:0]  dmp_esn0 = '0;

  // unit outputs
  logic [32*NUM_CARRIERS-1:0]  ctx_shadow_cfg;
  logic [32*NUM_CARRIERS-1:0]  ctx_shadow_step;
  logic [32*NUM_CARRIERS-1:0]  ctx_shadow_tloop;
  logic [24*NUM_CARRIERS-1:0]  ctx_shadow_tpull;
  logic [32*NUM_CARRIERS-1:0]  ctx_shadow_cloop;
  logic [32*NUM_CARRIERS-1:0]  ctx_shadow_cacq;
  logic [11*NUM_CARRIERS-1:0]  ctx_shadow_ring;
  logic [48*NUM_CARRIERS-1:0]  ctx_shadow_apsk;
  logic [NUM_CARRIERS-1:0]     ctx_pending;
  logic [NUM_CARRIERS-1:0]     ctx_mark_pending;
  logic [NUM_CARRIERS-1:0]     ctx_direct_apply;
  logic                        ctx_align_hold;
  logic                        ctx_resync;
  logic [31:0]                 ctx_agc;
  logic [31:0]                 ctx_llr_scale;
  logic [31:0]                 ctx_tlock;
  logic [31:0]                 ctx_clock;
  logic [31:0]                 ctx_rho_min;
  logic [31:0]                 ctx_est;
  logic                        ctx_coef_wr_valid;
  logic [2:0]                  ctx_coef_wr_set;
  logic [4:0]                  ctx_coef_wr_index;
  logic [15:0]                 ctx_coef_wr_data;
  logic [2:0]                  ctx_coef_rd_set;
  logic [4:0]                  ctx_coef_rd_index;

  pzl_ctx #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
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
      .ctx_shadow_ring  (ctx_shadow_ring),
      .ctx_shadow_apsk  (ctx_shadow_apsk),
      .ctx_pending      (ctx_pending),
      .ctx_mark_pending (ctx_mark_pending),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_align_hold   (ctx_align_hold),
      .ctx_resync       (ctx_resync),
      .ctx_agc          (ctx_agc),
      .ctx_llr_scale    (ctx_llr_scale),
      .ctx_tlock        (ctx_tlock),
      .ctx_clock        (ctx_clock),
      .ctx_rho_min      (ctx_rho_min),
      .ctx_est          (ctx_est),
      .ctx_coef_wr_valid(ctx_coef_wr_valid),
      .ctx_coef_wr_set  (ctx_coef_wr_set),
      .ctx_coef_wr_index(ctx_coef_wr_index),
      .ctx_coef_wr_data (ctx_coef_wr_data),
      .ctx_coef_rd_set  (ctx_coef_rd_set),
      .ctx_coef_rd_index(ctx_coef_rd_index)
  );

  // error bookkeeping
  int errors = 0;
  int checks = 0;

  function automatic void expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      $display("ERROR %0t %s: seen 0x%0h, expected 0x%0h", $time, what, seen, expected);
    end
  endfunction

  // cycle count, sampled one unit after the falling edge
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  // matched filter stand-ins: coefficient table and active enable
  logic [15:0] coef_table [PZL_NUM_SETS][PZL_NUM_COEF];

  assign mf_coef_rd_data = (ctx_coef_rd_index < PZL_NUM_COEF) ?
                           coef_table[ctx_coef_rd_set][ctx_coef_rd_index] : 16'h0;

  always @(posedge clk) begin
    if (ctx_coef_wr_valid) begin
      coef_table[ctx_coef_wr_set][ctx_coef_wr_index] <= ctx_coef_wr_data;
    end
  end

  // the ingress loads its active enable at a direct apply and at a marked disable
  logic model_ingress = 1'b1;

  always @(posedge clk) begin
    if (model_ingress) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ctx_direct_apply[c]) begin
          ing_active_enable[c] <= ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT];
        end else if (ing_applied_valid && ing_applied_slot == c) begin
          ing_active_enable[c] <= ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT];
        end
      end
    end
  end

  // apb master
  logic        last_error;
  logic [31:0] last_data;
  longint      last_cycle;
  int          last_wait;

  task automatic apb_access(input logic write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe);
    // the setup phase starts in the current cycle when called after its falling edge
    if (($time % 10) >= 5) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = strobe;
    @(negedge clk);
    penable = 1'b1;
    #1;
    last_wait = 0;
    while (!pready) begin
      last_wait++;
      @(negedge clk);
      #1;
    end
    last_error = pslverr;
    last_data  = prdata;
    last_cycle = cycle;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    apb_access(1'b1, address, data, 4'hF);
  endtask

  task automatic apb_read(input logic [15:0] address);
    apb_access(1'b0, address, 32'h0, 4'h0);
  endtask

  task automatic expect_read(string what, logic [15:0] address, logic [31:0] expected);
    apb_read(address);
    expect_equal({what, " error"}, last_error, 0);
    expect_equal(what, last_data, expected);
  endtask

  task automatic expect_write_ok(string what, logic [15:0] address, logic [31:0] data);
    apb_write(address, data);
    expect_equal({what, " error"}, last_error, 0);
  endtask

  task automatic expect_write_refused(string what, logic [15:0] address, logic [31:0] data,
                                      logic [3:0] strobe = 4'hF);
    apb_access(1'b1, address, data, strobe);
    expect_equal({what, " refused"}, last_error, 1);
  endtask

  task automatic expect_read_refused(string what, logic [15:0] address);
    apb_read(address);
    expect_equal({what, " refused"}, last_error, 1);
    expect_equal({what, " data"}, last_data, 0);
  endtask

  function automatic logic [15:0] carrier_address(int c, logic [5:0] offset);
    return PZL_CARRIER_BASE + 16'(PZL_CARRIER_STRIDE * c) + {10'd0, offset};
  endfunction

  function automatic logic [15:0] coef_address(int set, int index);
    return PZL_COEF_BASE + 16'(PZL_COEF_SET_STRIDE * set + 4 * index);
  endfunction

  // output sink and scoreboard
  int          sink_mode = 1;
  int          sent_count [NUM_CARRIERS];
  int          delivered_count [NUM_CARRIERS];
  int          missing_count [NUM_CARRIERS];
  logic [15:0] next_sequence [NUM_CARRIERS];
  logic [15:0] source_sequence [NUM_CARRIERS];
  logic [31:0] sent_payload [NUM_CARRIERS][65536];
  longint      beats_total = 0;
  longint      first_beat_cycle = -1;
  longint      last_beat_cycle = -1;

  // drives one symbol in the current cycle and records what the sink must see
  task automatic drive_symbol(int c, logic apply, logic [31:0] payload);
    dmp_valid = 1'b1;
    dmp_slot  = SLOT_W'(c);
    dmp_apply = apply;
    {dmp_clock, dmp_tlock, dmp_mod, dmp_hard, dmp_llr} = payload;
    sent_payload[c][source_sequence[c]] = payload;
    source_sequence[c]++;
    sent_count[c]++;
  endtask

  // one-cycle events driven on the falling edge
  task automatic pulse_report(int unit_index, int c);
    @(negedge clk);
    case (unit_index)
      0: begin ing_applied_valid = 1'b1; ing_applied_slot = SLOT_W'(c); end
      1: begin mf_applied_valid  = 1'b1; mf_applied_slot  = SLOT_W'(c); end
      2: begin itp_applied_valid = 1'b1; itp_applied_slot = SLOT_W'(c); end
      3: begin ted_applied_valid = 1'b1; ted_applied_slot = SLOT_W'(c); end
      4: begin cpr_applied_valid = 1'b1; cpr_applied_slot = SLOT_W'(c); end
      5: begin dmp_applied_valid = 1'b1; dmp_applied_slot = SLOT_W'(c); end
      default: drive_symbol(c, 1'b1, $urandom());
    endcase
    #1;
    @(negedge clk);
    ing_applied_valid = 1'b0;
    mf_applied_valid  = 1'b0;
    itp_applied_valid = 1'b0;
    ted_applied_valid = 1'b0;
    cpr_applied_valid = 1'b0;
    dmp_applied_valid = 1'b0;
    dmp_valid         = 1'b0;
    dmp_apply         = 1'b0;
    #1;
  endtask

  // enable through a direct apply of an idle carrier
  task automatic enable_carrier(int c, logic [31:0] cfg);
    expect_write_ok("CFG enable", carrier_address(c, PZL_CREG_CFG), cfg | 32'h1);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    wait_cycles(3 + LOAD_LAG);
    expect_equal("enabled by direct apply", ing_active_enable[c], 1);
    expect_equal("enable pending cleared", ctx_pending[c], 0);
  endtask

  // marked disable completed by the ingress report alone, then the drain
  task automatic disable_carrier(int c);
    expect_write_ok("CFG disable", carrier_address(c, PZL_CREG_CFG), 32'h22);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    pulse_report(0, c);
    wait_cycles(DRAIN + 2 + LOAD_LAG);
    expect_equal("disable pending cleared", ctx_pending[c], 0);
    expect_equal("disabled", ing_active_enable[c], 0);
  endtask

  always @(negedge clk) begin
    case (sink_mode)
      0: m_axis_tready <= 1'b0;
      1: m_axis_tready <= 1'b1;
      default: m_axis_tready <= ($urandom_range(0, 99) < sink_mode);
    endcase
  end

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      int          c;
      logic [15:0] sequence_number;
      logic        drop;
      c               = int'(m_axis_tdata[PZL_BEAT_CARRIER_LSB +: PZL_BEAT_CARRIER_W]);
      sequence_number = m_axis_tdata[PZL_BEAT_SEQ_LSB +: PZL_SEQ_W];
      drop            = m_axis_tdata[PZL_BEAT_DROP_BIT];
      beats_total++;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      expect_equal("beat reserved bits", {m_axis_tdata[63:61], m_axis_tdata[55:49]}, 0);
      if (c >= NUM_CARRIERS) begin
        expect_equal("beat carrier in range", c, 0);
      end else begin
        expect_equal("beat payload", m_axis_tdata[31:0], sent_payload[c][sequence_number]);
        expect_equal("beat drop flag", drop, sequence_number != next_sequence[c]);
        missing_count[c] += int'(16'(sequence_number - next_sequence[c]));
        next_sequence[c] = sequence_number + 1'b1;
        delivered_count[c]++;
      end
    end
  end

  task automatic send_symbol(int c, logic apply = 1'b0);
    @(negedge clk);
    drive_symbol(c, apply, $urandom());
    #1;
    @(negedge clk);
    dmp_valid = 1'b0;
    dmp_apply = 1'b0;
  endtask

  // tests
  task automatic test_reset_values();
    expect_equal("pready in reset", pready, 0);
    expect_equal("m_axis_tvalid in reset", m_axis_tvalid, 0);
    expect_equal("irq in reset", irq, 0);
    wait_cycles(2);
    rst_n = 1'b1;
    next_cycle();
    expect_equal("pready after reset", pready, 1);

    expect_read("ID", PZL_REG_ID, PZL_ID_VALUE);
    expect_read("ID byte address", PZL_REG_ID + 16'd3, PZL_ID_VALUE);
    expect_read("BUILD", PZL_REG_BUILD, NUM_CARRIERS);
    expect_read("CTRL", PZL_REG_CTRL, 0);
    expect_read("COMMIT", PZL_REG_COMMIT, 0);
    expect_read("IRQ_STATUS", PZL_REG_IRQ_STATUS, 0);
    expect_read("IRQ_ENABLE", PZL_REG_IRQ_ENABLE, 0);
    expect_read("SLOT_ERRORS", PZL_REG_SLOT_ERRORS, 0);
    expect_read("STATUS", PZL_REG_STATUS, 0);
    expect_read("AGC", PZL_REG_AGC, PZL_AGC_RESET);
    expect_read("LLR_SCALE", PZL_REG_LLR_SCALE, PZL_LLR_SCALE_RESET);
    expect_read("TLOCK", PZL_REG_TLOCK, PZL_TLOCK_RESET);
    expect_read("CLOCK", PZL_REG_CLOCK, PZL_CLOCK_RESET);
    expect_read("RHO_MIN", PZL_REG_RHO_MIN, PZL_RHO_MIN_RESET);
    expect_read("EST", PZL_REG_EST, PZL_EST_RESET);
    for (int c = 0; c < NUM_CARRIERS; c += NUM_CARRIERS - 1) begin
      expect_read("CFG reset", carrier_address(c, PZL_CREG_CFG), 32'h22);
      expect_read("STEP reset", carrier_address(c, PZL_CREG_STEP), 32'h8000_0000);
      expect_read("TLOOP reset", carrier_address(c, PZL_CREG_TLOOP), PZL_TLOOP_RESET);
      expect_read("TPULL reset", carrier_address(c, PZL_CREG_TPULL), 32'h0041_8937);
      expect_read("CLOOP reset", carrier_address(c, PZL_CREG_CLOOP), PZL_CLOOP_RESET);
      expect_read("CACQ reset", carrier_address(c, PZL_CREG_CACQ), PZL_CACQ_RESET);
      expect_read("RING reset", carrier_address(c, PZL_CREG_RING), 32'h2DA);
      expect_read("GAPS reset", carrier_address(c, PZL_CREG_GAPS), 0);
      expect_read("DROPS reset", carrier_address(c, PZL_CREG_DROPS), 0);
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      expect_equal("APSK reset", ctx_shadow_apsk[48*c +: 48], ring_model(RING_RESET_GAMMA));
    end
    check_ring_accuracy("APSK reset", RING_RESET_GAMMA, ctx_shadow_apsk[47:0]);
  endtask

  task automatic test_access_rules();
    logic [15:0] unmapped [$];
    logic [15:0] read_only [$];

    // unmapped addresses
    unmapped = '{16'h0038, 16'h003C, 16'h00FC,
                 carrier_address(0, 6'h1C), carrier_address(0, 6'h38),
                 carrier_address(NUM_CARRIERS - 1, 6'h3C),
                 PZL_CARRIER_BASE + 16'(PZL_CARRIER_STRIDE * NUM_CARRIERS),
                 16'h0FFC, coef_address(0, 21), coef_address(7, 31), 16'h1400, 16'hFFFC};
    foreach (unmapped[i]) begin
      expect_read_refused($sformatf("unmapped read 0x%04h", unmapped[i]), unmapped[i]);
      expect_write_refused($sformatf("unmapped write 0x%04h", unmapped[i]), unmapped[i],
                           32'hFFFF_FFFF);
    end
    expect_read("RING after unmapped write", carrier_address(0, PZL_CREG_RING), 32'h2DA);

    // partial strobes, checked on every kind of writable register
    expect_write_refused("partial AGC", PZL_REG_AGC, 32'h0, 4'b0111);
    expect_read("AGC unchanged", PZL_REG_AGC, PZL_AGC_RESET);
    expect_write_refused("partial CFG", carrier_address(1, PZL_CREG_CFG), 32'h0, 4'b0001);
    expect_read("CFG unchanged", carrier_address(1, PZL_CREG_CFG), 32'h22);
    expect_write_refused("partial COMMIT", PZL_REG_COMMIT, 32'h1, 4'b0001);
    expect_equal("no pending after partial COMMIT", ctx_pending, 0);
    expect_write_refused("partial CTRL", PZL_REG_CTRL, 32'h1, 4'b1110);
    apb_read(PZL_REG_AGC);
    expect_equal("read ignores pstrb", last_error, 0);

    // read-only registers
    read_only = '{PZL_REG_ID, PZL_REG_BUILD, PZL_REG_STATUS,
                  carrier_address(2, PZL_CREG_STATUS), carrier_address(2, PZL_CREG_ESN0),
                  carrier_address(2, PZL_CREG_FREQ), carrier_address(2, PZL_CREG_AGC_GAIN)};
    foreach (read_only[i]) begin
      expect_write_refused($sformatf("read-only 0x%04h", read_only[i]), read_only[i], 32'h0);
    end
    expect_read("ID unchanged", PZL_REG_ID, PZL_ID_VALUE);

    // reserved bits
    expect_write_ok("AGC all ones", PZL_REG_AGC, 32'hFFFF_FFFF);
    expect_read("AGC fields", PZL_REG_AGC, 32'h001F_1FFF);
    expect_equal("ctx_agc", ctx_agc, 32'h001F_1FFF);
    expect_write_ok("TLOCK all ones", PZL_REG_TLOCK, 32'hFFFF_FFFF);
    expect_read("TLOCK fields", PZL_REG_TLOCK, 32'h000F_FFFF);
    expect_write_ok("CLOCK all ones", PZL_REG_CLOCK, 32'hFFFF_FFFF);
    expect_read("CLOCK fields", PZL_REG_CLOCK, 32'h000F_FFFF);
    expect_equal("ctx_clock", ctx_clock, 32'h000F_FFFF);
    expect_write_ok("EST all ones", PZL_REG_EST, 32'hFFFF_FFFF);
    expect_read("EST fields", PZL_REG_EST, 32'h00FF_FFFF);
    expect_equal("ctx_est", ctx_est, 32'h00FF_FFFF);
    expect_write_ok("IRQ_ENABLE all ones", PZL_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read("IRQ_ENABLE fields", PZL_REG_IRQ_ENABLE, 32'h1F);
    expect_write_ok("IRQ_ENABLE clear", PZL_REG_IRQ_ENABLE, 32'h0);
    expect_write_ok("CTRL without resync", PZL_REG_CTRL, 32'hFFFF_FFFE);
    expect_read("CTRL reads zero", PZL_REG_CTRL, 0);
    expect_write_ok("CFG all ones", carrier_address(3, PZL_CREG_CFG), 32'hFFFF_FF00);
    expect_read("CFG fields", carrier_address(3, PZL_CREG_CFG), 32'h0);
    expect_write_ok("STEP", carrier_address(3, PZL_CREG_STEP), 32'hFFFF_FFFF);
    expect_read("STEP", carrier_address(3, PZL_CREG_STEP), 32'hFFFF_FFFF);
    expect_equal("ctx_shadow_step", ctx_shadow_step[32*3 +: 32], 32'hFFFF_FFFF);
    expect_write_ok("TLOOP all ones", carrier_address(3, PZL_CREG_TLOOP), 32'hFFFF_FFFF);
    expect_read("TLOOP fields", carrier_address(3, PZL_CREG_TLOOP), 32'h9FFF_1FFF);
    expect_write_ok("TPULL all ones", carrier_address(3, PZL_CREG_TPULL), 32'hFFFF_FFFF);
    expect_read("TPULL fields", carrier_address(3, PZL_CREG_TPULL), 32'h00FF_FFFF);
    expect_equal("ctx_shadow_tpull", ctx_shadow_tpull[24*3 +: 24], 24'hFF_FFFF);
    expect_write_ok("CLOOP all ones", carrier_address(3, PZL_CREG_CLOOP), 32'hFFFF_FFFF);
    expect_read("CLOOP fields", carrier_address(3, PZL_CREG_CLOOP), 32'h1FFF_1FFF);
    expect_write_ok("CACQ all ones", carrier_address(3, PZL_CREG_CACQ), 32'hFFFF_FFFF);
    expect_read("CACQ fields", carrier_address(3, PZL_CREG_CACQ), 32'h00FF_1FFF);
    expect_write_ok("RING all ones", carrier_address(3, PZL_CREG_RING), 32'hFFFF_FFFF);
    expect_read("RING fields", carrier_address(3, PZL_CREG_RING), 32'h7FF);
    expect_equal("ctx_shadow_ring", ctx_shadow_ring[11*3 +: 11], 11'h7FF);
    expect_read("neighbour CFG untouched", carrier_address(4, PZL_CREG_CFG), 32'h22);

    expect_write_ok("LLR_SCALE all ones", PZL_REG_LLR_SCALE, 32'hFFFF_FFFF);
    expect_read("LLR_SCALE fields", PZL_REG_LLR_SCALE, 32'h0000_FFFF);
    expect_write_ok("RHO_MIN all ones", PZL_REG_RHO_MIN, 32'hFFFF_FFFF);
    expect_read("RHO_MIN fields", PZL_REG_RHO_MIN, 32'h0000_FFFF);

    // effect from the cycle after the write
    apb_write(PZL_REG_LLR_SCALE, 32'h0000_0123);
    expect_equal("LLR_SCALE applied after write", ctx_llr_scale, 32'h123);
    expect_write_ok("RHO_MIN", PZL_REG_RHO_MIN, 32'h0000_0777);
    expect_equal("ctx_rho_min", ctx_rho_min, 32'h777);
  endtask

  task automatic test_readback();
    int c;
    c = NUM_CARRIERS - 2;
    ted_lock[c]                = 1'b1;
    cpr_acquiring[c]           = 1'b1;
    dmp_esn0[16*c +: 16]       = 16'hBEEF;
    cpr_freq[32*c +: 32]       = 32'hFEDC_BA98;
    ing_agc_gain[16*c +: 16]   = 16'h8123;
    ing_aligned                = 1'b1;
    expect_read("CSTATUS", carrier_address(c, PZL_CREG_STATUS), 32'h9);
    expect_read("ESN0", carrier_address(c, PZL_CREG_ESN0), 32'hBEEF);
    expect_read("FREQ", carrier_address(c, PZL_CREG_FREQ), 32'hFEDC_BA98);
    expect_read("AGC_GAIN", carrier_address(c, PZL_CREG_AGC_GAIN), 32'h8123);
    expect_read("STATUS aligned", PZL_REG_STATUS, 32'h1);
    ing_resync_busy = 1'b1;
    expect_read("STATUS resync", PZL_REG_STATUS, 32'h3);
    ing_resync_busy = 1'b0;
    ted_lock[c]      = 1'b0;
    cpr_acquiring[c] = 1'b0;

    // resync request
    apb_write(PZL_REG_CTRL, 32'h1);
    begin
      longint t;
      t = last_cycle;
      expect_equal("resync pulse in t + 1", ctx_resync, 1);
      expect_equal("resync pulse cycle", cycle, t + 1);
      next_cycle();
      expect_equal("resync pulse one cycle", ctx_resync, 0);
    end
  endtask

  task automatic test_coefficients();
    for (int s = 0; s < PZL_NUM_SETS; s++) begin
      for (int k = 0; k < PZL_NUM_COEF; k++) begin
        coef_table[s][k] = 16'(s * 1000 - k * 17 - 4000);
      end
    end
    expect_read("coef read positive", coef_address(7, 0), 32'(3000));
    expect_read("coef read negative", coef_address(0, 20), 32'hFFFF_EF0C);
    expect_write_ok("coef write", coef_address(2, 5), 32'hFFFF_8001);
    expect_read("coef written", coef_address(2, 5), 32'hFFFF_8001);

    // a set in use through the shadow configuration of an enabled carrier
    expect_write_ok("CFG enable set 4", carrier_address(1, PZL_CREG_CFG), 32'h81);
    expect_write_refused("coef of shadow enabled set", coef_address(4, 0), 32'h1);
    expect_read("coef unchanged", coef_address(4, 0), 32'(0));
    expect_write_ok("CFG disable set 4", carrier_address(1, PZL_CREG_CFG), 32'h80);
    expect_write_ok("coef of disabled idle set", coef_address(4, 0), 32'h1);

    // sets in use through the active and shadow sets of a carrier that is not idle
    enable_carrier(5, 32'h40);
    mf_active_set[3*5 +: 3] = 3'd2;
    expect_write_refused("coef of active set", coef_address(2, 3), 32'h1);
    expect_write_ok("coef of unused set", coef_address(6, 3), 32'h1);
    expect_write_ok("CFG shadow set 6, disabled", carrier_address(5, PZL_CREG_CFG), 32'hC0);
    expect_write_refused("coef of shadow set while active", coef_address(6, 3), 32'h2);
    expect_write_refused("coef of active set while shadow disabled", coef_address(2, 3), 32'h2);
    expect_write_ok("coef of other set", coef_address(3, 3), 32'h1);
    disable_carrier(5);
    mf_active_set = '0;
    expect_write_ok("coef of set after idle", coef_address(2, 3), 32'h2);
    expect_read("coef written after idle", coef_address(2, 3), 32'h2);

    // running on set 2, shadow set changed to 5 and not committed, so both stay in use
    enable_carrier(4, 32'h40);
    mf_active_set[3*4 +: 3] = 3'd2;
    expect_write_ok("CFG shadow set 5, enabled, no commit", carrier_address(4, PZL_CREG_CFG), 32'hA1);
    expect_equal("shadow change leaves the carrier enabled", ing_active_enable[4], 1);
    expect_write_refused("coef of running set with another shadow set", coef_address(2, 7), 32'h3);
    expect_read("running set unchanged", coef_address(2, 7), 32'(2000 - 7 * 17 - 4000));
    expect_write_refused("coef of uncommitted shadow set", coef_address(5, 7), 32'h3);
    expect_write_ok("coef of a set neither selects", coef_address(3, 7), 32'h3);
    disable_carrier(4);
    mf_active_set = '0;
    expect_write_ok("coef of set 2 after disable", coef_address(2, 7), 32'h3);
    expect_write_ok("CFG back to reset", carrier_address(1, PZL_CREG_CFG), 32'h22);
    expect_write_ok("CFG back to reset", carrier_address(3, PZL_CREG_CFG), 32'h22);
  endtask

  task automatic test_counters();
    int c;
    c = 1;

    // gaps against clears
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      ing_gap_valid = 1'b1;
      ing_gap_slot  = SLOT_W'(c);
      @(negedge clk);
      ing_gap_valid = 1'b0;
    end
    expect_read("GAPS", carrier_address(c, PZL_CREG_GAPS), 5);
    expect_read("GAPS other carrier", carrier_address(c + 1, PZL_CREG_GAPS), 0);
    expect_write_refused("GAPS partial clear", carrier_address(c, PZL_CREG_GAPS), 0, 4'b0011);
    expect_read("GAPS kept", carrier_address(c, PZL_CREG_GAPS), 5);
    expect_write_ok("GAPS clear", carrier_address(c, PZL_CREG_GAPS), 32'h1234);
    expect_read("GAPS cleared", carrier_address(c, PZL_CREG_GAPS), 0);

    // clear in the cycle of an increment leaves one
    fork
      apb_write(carrier_address(c, PZL_CREG_GAPS), 0);
      begin
        @(negedge clk);
        ing_gap_valid = 1'b1;
        ing_gap_slot  = SLOT_W'(c);
        @(negedge clk);
        ing_gap_valid = 1'b0;
      end
    join
    expect_read("GAPS clear against increment", carrier_address(c, PZL_CREG_GAPS), 1);

    fork
      apb_write(PZL_REG_SLOT_ERRORS, 0);
      begin
        @(negedge clk);
        ing_slot_error = 1'b1;
        @(negedge clk);
        ing_slot_error = 1'b0;
      end
    join
    expect_read("SLOT_ERRORS clear against increment", PZL_REG_SLOT_ERRORS, 1);

    // saturation
    @(negedge clk);
    ing_slot_error = 1'b1;
    repeat (65540) @(negedge clk);
    ing_slot_error = 1'b0;
    expect_read("SLOT_ERRORS saturates", PZL_REG_SLOT_ERRORS, 32'hFFFF);
    expect_write_ok("SLOT_ERRORS clear", PZL_REG_SLOT_ERRORS, 0);
    expect_read("SLOT_ERRORS cleared", PZL_REG_SLOT_ERRORS, 0);
    @(negedge clk);
    ing_gap_valid = 1'b1;
    ing_gap_slot  = SLOT_W'(c);
    repeat (65537) @(negedge clk);
    ing_gap_valid = 1'b0;
    expect_read("GAPS saturates", carrier_address(c, PZL_CREG_GAPS), 32'hFFFF);
    expect_write_ok("GAPS clear", carrier_address(c, PZL_CREG_GAPS), 0);
  endtask

  task automatic test_interrupts();
    expect_read("IRQ_STATUS sticky events", PZL_REG_IRQ_STATUS, 32'h5);
    expect_equal("irq disabled", irq, 0);
    expect_write_ok("IRQ_ENABLE gap", PZL_REG_IRQ_ENABLE, 32'h4);
    expect_equal("irq level", irq, 1);
    expect_write_ok("IRQ_STATUS clear slot error", PZL_REG_IRQ_STATUS, 32'h1);
    expect_read("IRQ_STATUS gap left", PZL_REG_IRQ_STATUS, 32'h4);
    expect_write_ok("IRQ_STATUS clear gap", PZL_REG_IRQ_STATUS, 32'h4);
    expect_equal("irq low after clear", irq, 0);
    expect_read("IRQ_STATUS clear", PZL_REG_IRQ_STATUS, 0);

    // clear against a new event keeps the bit
    fork
      apb_write(PZL_REG_IRQ_STATUS, 32'h4);
      begin
        @(negedge clk);
        ing_gap_valid = 1'b1;
        ing_gap_slot  = '0;
        @(negedge clk);
        ing_gap_valid = 1'b0;
      end
    join
    expect_read("IRQ_STATUS kept against clear", PZL_REG_IRQ_STATUS, 32'h4);
    expect_equal("irq kept", irq, 1);
    expect_write_ok("IRQ_STATUS clear gap", PZL_REG_IRQ_STATUS, 32'h4);

    // lock loss counts only for an enabled carrier
    @(negedge clk);
    ted_lock[2] = 1'b1;
    cpr_lock[3] = 1'b1;
    @(negedge clk);
    ted_lock[2] = 1'b0;
    cpr_lock[3] = 1'b0;
    wait_cycles(2);
    expect_read("no lock loss while disabled", PZL_REG_IRQ_STATUS, 0);
    enable_carrier(2, 32'h22);
    enable_carrier(3, 32'h22);
    @(negedge clk);
    ted_lock[2] = 1'b1;
    @(negedge clk);
    ted_lock[2] = 1'b0;
    wait_cycles(1);
    expect_read("timing lock loss", PZL_REG_IRQ_STATUS, 32'h8);
    @(negedge clk);
    cpr_lock[3] = 1'b1;
    @(negedge clk);
    cpr_lock[3] = 1'b0;
    wait_cycles(1);
    expect_read("carrier lock loss", PZL_REG_IRQ_STATUS, 32'h18);
    expect_write_ok("IRQ_ENABLE clock loss", PZL_REG_IRQ_ENABLE, 32'h10);
    expect_equal("irq clock loss", irq, 1);
    expect_write_ok("IRQ_STATUS clear all", PZL_REG_IRQ_STATUS, 32'h1F);
    expect_equal("irq low", irq, 0);
    expect_write_ok("IRQ_ENABLE off", PZL_REG_IRQ_ENABLE, 32'h0);
    disable_carrier(2);
    disable_carrier(3);
  endtask

  // commit to an idle carrier: direct apply in t + 2, pending reads 0 from t + 3 + LOAD_LAG
  task automatic test_commit_idle();
    longint      t;
    int          c;
    logic [31:0] step;
    c = 2;
    expect_write_ok("CFG enable", carrier_address(c, PZL_CREG_CFG), 32'h23);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    t = last_cycle;
    expect_equal("commit idle t + 1 cycle", cycle, t + 1);
    expect_equal("pending t + 1", ctx_pending[c], 1);
    expect_equal("mark pending t + 1", ctx_mark_pending[c], 1);
    expect_equal("no apply t + 1", ctx_direct_apply, 0);
    expect_equal("no hold t + 1", ctx_align_hold, 0);
    next_cycle();
    expect_equal("pending t + 2", ctx_pending[c], 1);
    expect_equal("no mark in the apply cycle", ctx_mark_pending[c], 0);
    expect_equal("direct apply t + 2", ctx_direct_apply, NUM_CARRIERS'(1 << c));
    expect_equal("hold t + 2", ctx_align_hold, 1);
    next_cycle();
    expect_equal("pending t + 3", ctx_pending[c], 1);
    expect_equal("apply one cycle", ctx_direct_apply, 0);
    expect_equal("hold t + 3", ctx_align_hold, 1);
    expect_equal("active enable", ing_active_enable[c], 1);
    next_cycle();
    expect_equal("hold t + 4", ctx_align_hold, 1);
    next_cycle();
    expect_equal("hold ends t + 5", ctx_align_hold, 0);

    // load window: pending without mark until t + 2 + LOAD_LAG
    while (cycle <= t + 2 + LOAD_LAG) begin
      expect_equal("pending in the load window", ctx_pending[c], 1);
      expect_equal("no mark in the load window", ctx_mark_pending[c], 0);
      expect_equal("no second apply", ctx_direct_apply, 0);
      next_cycle();
    end
    expect_equal("clear at t + 3 + LOAD_LAG", cycle, t + 3 + LOAD_LAG);
    expect_equal("pending cleared", ctx_pending[c], 0);
    expect_equal("mark pending cleared", ctx_mark_pending[c], 0);

    // COMMIT reads 1 up to t + 2 + LOAD_LAG, shadow writes refused in the window
    apb_read(carrier_address(c + 1, PZL_CREG_STEP));
    step = last_data;
    apb_write(PZL_REG_COMMIT, 32'(1 << (c + 1)));
    t = last_cycle;
    apb_read(PZL_REG_COMMIT);
    expect_equal("COMMIT read cycle", last_cycle, t + 2);
    expect_equal("COMMIT reads pending", last_data, 32'(1 << (c + 1)));
    expect_write_refused("shadow write in the load window", carrier_address(c + 1, PZL_CREG_STEP),
                         ~step);
    expect_equal("refused write cycle", last_cycle, t + 4);
    expect_read("STEP kept in the load window", carrier_address(c + 1, PZL_CREG_STEP), step);
    while (last_cycle < t + 2 + LOAD_LAG) begin
      apb_read(PZL_REG_COMMIT);
      expect_equal("COMMIT reads pending until t + 2 + LOAD_LAG", last_data, 32'(1 << (c + 1)));
    end
    expect_equal("last pending read cycle", last_cycle, t + 2 + LOAD_LAG);

    // and 0 from t + 3 + LOAD_LAG, read on the odd cycles
    apb_write(PZL_REG_COMMIT, 32'(1 << (c + 2)));
    t = last_cycle;
    next_cycle();
    apb_read(PZL_REG_COMMIT);
    expect_equal("COMMIT odd read cycle", last_cycle, t + 3);
    while (last_cycle < t + 1 + LOAD_LAG) begin
      expect_equal("COMMIT reads pending before the clear", last_data, 32'(1 << (c + 2)));
      apb_read(PZL_REG_COMMIT);
    end
    expect_equal("COMMIT reads pending at t + 1 + LOAD_LAG", last_data, 32'(1 << (c + 2)));
    apb_read(PZL_REG_COMMIT);
    expect_equal("first clear read cycle", last_cycle, t + 3 + LOAD_LAG);
    expect_equal("COMMIT reads cleared", last_data, 0);
  endtask

  // marked commit on an enabled carrier, reports in a scripted order
  task automatic test_commit_marked();
    int     c;
    int     order [7];
    longint t;
    c = 2;
    order = '{3, 0, 4, 1, 5, 2, 6};
    expect_equal("carrier enabled", ing_active_enable[c], 1);
    expect_write_ok("STEP before commit", carrier_address(c, PZL_CREG_STEP), 32'h9000_0000);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    t = last_cycle;
    next_cycle();
    expect_equal("marked pending", ctx_pending[c], 1);
    expect_equal("marked no direct apply", ctx_direct_apply, 0);

    expect_write_refused("shadow write while pending", carrier_address(c, PZL_CREG_STEP),
                         32'h1);
    expect_read("shadow kept", carrier_address(c, PZL_CREG_STEP), 32'h9000_0000);
    expect_write_ok("other carrier shadow", carrier_address(c + 1, PZL_CREG_STEP), 32'h8800_0000);

    // reports for another carrier do not count
    for (int unit_index = 0; unit_index < 7; unit_index++) begin
      pulse_report(unit_index, c + 1);
    end
    for (int i = 0; i < 6; i++) begin
      pulse_report(order[i], c);
      expect_equal($sformatf("pending after %0d reports", i + 1), ctx_pending[c], 1);
      apb_write(PZL_REG_COMMIT, 32'(1 << c));
    end
    wait_cycles(40);
    expect_equal("pending waits for last report", ctx_pending[c], 1);

    // the fifo report lands one cycle after dmp_valid
    @(negedge clk);
    drive_symbol(c, 1'b1, $urandom());
    #1;
    expect_equal("pending in cycle d", ctx_pending[c], 1);
    @(negedge clk);
    dmp_valid = 1'b0;
    dmp_apply = 1'b0;
    #1;
    expect_equal("pending in write cycle", ctx_pending[c], 1);
    next_cycle();
    expect_equal("pending clear after last report", ctx_pending[c], 0);
    wait_cycles(4);
    expect_equal("ignored commit does not return", ctx_pending[c], 0);
    expect_equal("no direct apply for marked", ctx_direct_apply, 0);
    expect_equal("shadow value out", ctx_shadow_step[32*c +: 32], 32'h9000_0000);
    next_cycle();
  endtask

  // COMMIT write in the cycle its old commit clears
  task automatic test_commit_race();
    int c;
    c = 2;
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    for (int unit_index = 0; unit_index < 7; unit_index++) begin
      if (unit_index != 4) pulse_report(unit_index, c);
    end
    expect_equal("pending before the race", ctx_pending[c], 1);
    fork
      apb_write(PZL_REG_COMMIT, 32'(1 << c));
      begin
        @(negedge clk);
        cpr_applied_valid = 1'b1;
        cpr_applied_slot  = SLOT_W'(c);
        @(negedge clk);
        cpr_applied_valid = 1'b0;
      end
    join
    expect_equal("clear against commit keeps it cleared", ctx_pending[c], 0);
    wait_cycles(3);
    expect_equal("still cleared", ctx_pending[c], 0);
  endtask

  // marked disable: pending until DRAIN cycles after the ingress report
  task automatic test_commit_disable();
    int     c;
    longint r;
    c = 2;
    expect_write_ok("CFG disable", carrier_address(c, PZL_CREG_CFG), 32'h22);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    for (int unit_index = 1; unit_index < 7; unit_index++) begin
      pulse_report(unit_index, c);
    end
    wait_cycles(10);
    expect_equal("disable pending after reports", ctx_pending[c], 1);
    @(negedge clk);
    ing_applied_valid = 1'b1;
    ing_applied_slot  = SLOT_W'(c);
    #1;
    r = cycle;
    @(negedge clk);
    ing_applied_valid = 1'b0;
    #1;
    while (cycle < r - ING_REPORT_LAT + DRAIN) begin
      expect_equal("disable no early apply", ctx_direct_apply[c], 0);
      expect_equal("disable pending while draining", ctx_pending[c], 1);
      next_cycle();
    end
    expect_equal("direct apply at s + DRAIN", ctx_direct_apply, NUM_CARRIERS'(1 << c));
    expect_equal("pending in s + DRAIN", ctx_pending[c], 1);
    next_cycle();
    expect_equal("disabled", ing_active_enable[c], 0);
    repeat (LOAD_LAG) begin
      expect_equal("disable pending in the load window", ctx_pending[c], 1);
      next_cycle();
    end
    expect_equal("pending clear after the load window", ctx_pending[c], 0);

    // now idle again, so the next commit applies in t + 2
    expect_write_ok("CFG set change", carrier_address(c, PZL_CREG_CFG), 32'h42);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    next_cycle();
    expect_equal("idle again", ctx_direct_apply, NUM_CARRIERS'(1 << c));
  endtask

  // commit while the pipeline is empty: direct apply after DRAIN idle cycles
  task automatic test_commit_empty();
    int     c;
    longint a;
    c = 4;
    expect_write_ok("CFG enable", carrier_address(c, PZL_CREG_CFG), 32'h23);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    wait_cycles(3 + LOAD_LAG);
    expect_equal("enabled", ing_active_enable[c], 1);
    expect_write_ok("STEP", carrier_address(c, PZL_CREG_STEP), 32'h8400_0000);
    @(negedge clk);
    ing_idle = 1'b1;
    #1;
    a = cycle;
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    while (cycle < a + DRAIN) begin
      expect_equal("empty no early apply", ctx_direct_apply[c], 0);
      next_cycle();
    end
    expect_equal("direct apply when empty", ctx_direct_apply, NUM_CARRIERS'(1 << c));
    expect_equal("hold when empty", ctx_align_hold, 1);
    wait_cycles(LOAD_LAG);
    expect_equal("pending when empty, end of the load window", ctx_pending[c], 1);
    next_cycle();
    expect_equal("pending clear when empty", ctx_pending[c], 0);

    // once empty, a further commit applies in t + 2
    expect_write_ok("STEP again", carrier_address(c, PZL_CREG_STEP), 32'h8500_0000);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    next_cycle();
    expect_equal("empty apply in t + 2", ctx_direct_apply, NUM_CARRIERS'(1 << c));
    wait_cycles(LOAD_LAG + 1);
    expect_equal("empty apply pending cleared", ctx_pending[c], 0);

    // a single accepted sample restarts the count
    @(negedge clk);
    ing_idle = 1'b0;
    @(negedge clk);
    ing_idle = 1'b1;
    #1;
    a = cycle;
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    while (cycle < a + DRAIN) begin
      expect_equal("restarted count no early apply", ctx_direct_apply[c], 0);
      next_cycle();
    end
    expect_equal("restarted count apply", ctx_direct_apply, NUM_CARRIERS'(1 << c));
    next_cycle();
    ing_idle = 1'b0;
    wait_cycles(LOAD_LAG);
  endtask

  // fifo: depth, drops, drop flag, sequence numbers and backpressure
  task automatic test_fifo_drops();
    int c;
    c = 1;
    wait_cycles(20);
    expect_equal("earlier beats drained", m_axis_tvalid, 0);
    sink_mode = 0;
    for (int i = 0; i < 25; i++) begin
      send_symbol(c);
      wait_cycles(2 * NUM_CARRIERS - 2);
    end
    wait_cycles(8);
    expect_equal("m_axis_tvalid held", m_axis_tvalid, 1);
    expect_equal("first beat sequence", m_axis_tdata[PZL_BEAT_SEQ_LSB +: PZL_SEQ_W], 0);
    expect_read("DROPS after overflow", carrier_address(c, PZL_CREG_DROPS),
                25 - PZL_FIFO_DEPTH - 3);
    expect_read("IRQ_STATUS drop", PZL_REG_IRQ_STATUS, 32'h2);
    sink_mode = 1;
    wait_cycles(30);
    expect_equal("delivered before the next symbol", delivered_count[c], PZL_FIFO_DEPTH + 3);
    send_symbol(c);
    wait_cycles(8);
    expect_equal("delivered after drop", delivered_count[c], PZL_FIFO_DEPTH + 4);
    expect_equal("missing equals drops", missing_count[c], 25 - PZL_FIFO_DEPTH - 3);
    expect_write_ok("IRQ_STATUS clear", PZL_REG_IRQ_STATUS, 32'h1F);
  endtask

  // all carriers under random backpressure, then full-rate drain
  task automatic test_fifo_random();
    int     total_sent;
    int     total_delivered;
    int     total_missing;
    longint start_beats;
    sink_mode = 25;
    for (int i = 0; i < 1500; i++) begin
      int c;
      c = i % NUM_CARRIERS;
      send_symbol(c, 1'b0);
      if (c == NUM_CARRIERS - 1) begin
        wait_cycles($urandom_range(0, 12));
      end
    end
    sink_mode = 1;
    wait_cycles(20 * NUM_CARRIERS + 20);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      send_symbol(c);
    end
    wait_cycles(20);
    total_sent      = 0;
    total_delivered = 0;
    total_missing   = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      apb_read(carrier_address(c, PZL_CREG_DROPS));
      expect_equal($sformatf("DROPS carrier %0d equals missing sequence numbers", c),
                   last_data, missing_count[c]);
      expect_equal($sformatf("carrier %0d sent = delivered + dropped", c),
                   sent_count[c], delivered_count[c] + missing_count[c]);
      total_sent      += sent_count[c];
      total_delivered += delivered_count[c];
      total_missing   += missing_count[c];
    end
    $display("random backpressure: %0d sent, %0d delivered, %0d dropped", total_sent,
             total_delivered, total_missing);
    expect_equal("some drops under backpressure", total_missing > 0, 1);

    // throughput: fill with the sink stopped, then one beat per cycle
    sink_mode = 0;
    for (int i = 0; i < 8 * NUM_CARRIERS; i++) begin
      send_symbol(i % NUM_CARRIERS);
    end
    wait_cycles(4);
    start_beats      = beats_total;
    first_beat_cycle = -1;
    sink_mode        = 1;
    wait_cycles(8 * NUM_CARRIERS + 10);
    expect_equal("all buffered beats delivered", beats_total - start_beats, 8 * NUM_CARRIERS);
    expect_equal("beats at one per cycle", last_beat_cycle - first_beat_cycle + 1,
                 8 * NUM_CARRIERS);
  endtask

  // sequence wrap with no backpressure and no drops
  task automatic test_sequence_wrap();
    int c;
    int missing_before;
    c = NUM_CARRIERS - 1;
    missing_before = missing_count[c];
    sink_mode = 1;
    while (source_sequence[c] != 16'hFFFE) begin
      @(negedge clk);
      drive_symbol(c, 1'b0, 32'(source_sequence[c]));
      @(negedge clk);
      dmp_valid = 1'b0;
    end
    for (int i = 0; i < 4; i++) begin
      send_symbol(c);
      wait_cycles(2 * NUM_CARRIERS);
    end
    wait_cycles(10);
    expect_equal("wrap delivered all", delivered_count[c], sent_count[c] - missing_count[c]);
    expect_equal("wrap no drops", missing_count[c] - missing_before, 0);
    expect_equal("wrap next sequence", next_sequence[c], 16'd2);
  endtask


  // ring-ratio constants: the integer algorithm of pzl_ctx_ring, written with plain division
  localparam RING_STALL = 24;
  localparam RING_RESET_GAMMA = 'h2DA;
  localparam real RING_TOLERANCE = 1.0;

  function automatic longint isqrt(longint value);
    longint low = 0;
    longint high = 64'd1 << 32;
    while (high - low > 1) begin
      longint middle = (low + high) / 2;
      if (middle * middle <= value) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function automatic logic [47:0] ring_model(int gamma);
    longint energy;
    longint root;
    longint inner;
    longint outer;
    longint norm;
    longint product;
    longint denominator;
    longint numerator;
    longint quotient;
    longint inverse;
    int     shift;
    energy = 65536 + 3 * longint'(gamma) * gamma;
    root   = isqrt(energy << 20);
    inner  = ((64'd1 << 34) / root + 1) / 2;
    outer  = ((longint'(gamma) << 26) / root + 1) / 2;
    shift  = 0;
    while ((energy >> shift) >= (64'd1 << 18)) shift++;
    norm        = energy >> shift;
    product     = (norm * norm) >> 8;
    denominator = product + (norm << (10 - shift)) - (64'd1 << (27 - 2 * shift));
    numerator   = 3 * product;
    if (denominator <= 0 || (numerator >> 4) >= denominator) begin
      inverse = 65535;
    end else begin
      quotient = (numerator << 14) / denominator;
      inverse  = (quotient >= 131071) ? 65535 : (quotient + 1) / 2;
    end
    return {16'(inverse), 16'(outer), 16'(inner)};
  endfunction

  // floating-point reference from the radii and k_a as defined, in LSB of Q2.14
  real ring_worst [3] = '{0.0, 0.0, 0.0};

  task automatic check_ring_accuracy(string what, int gamma, logic [47:0] word);
    real ratio;
    real inner;
    real outer;
    real k_a;
    real exact [3];
    real error;
    ratio = real'(gamma) / 256.0;
    inner = 2.0 / $sqrt(1.0 + 3.0 * ratio * ratio);
    outer = ratio * inner;
    k_a   = (inner * inner * inner * inner + 3.0 * outer * outer * outer * outer) / 4.0;
    exact[0] = inner * 16384.0;
    exact[1] = outer * 16384.0;
    exact[2] = (k_a < 2.0) ? 16384.0 / (2.0 - k_a) : 65535.0;
    if (exact[2] > 65535.0) exact[2] = 65535.0;
    for (int field = 0; field < 3; field++) begin
      error = real'(word[16*field +: 16]) - exact[field];
      if (error < 0.0) error = -error;
      if (error > ring_worst[field]) ring_worst[field] = error;
      checks++;
      if (error >= RING_TOLERANCE) begin
        errors++;
        $display("ERROR %0t %s gamma 0x%03h field %0d: 0x%04h, exact %f", $time, what, gamma,
                 field, word[16*field +: 16], exact[field]);
      end
    end
  endtask

  task automatic expect_apsk(string what, logic [47:0] expected [NUM_CARRIERS]);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      expect_equal($sformatf("%s carrier %0d", what, c), ctx_shadow_apsk[48*c +: 48], expected[c]);
    end
  endtask

  task automatic test_ring();
    logic [47:0] expected [NUM_CARRIERS];
    int          c;
    int          gamma;
    logic [31:0] data;
    sink_mode = 1;
    for (int i = 0; i < NUM_CARRIERS; i++) begin
      expected[i] = ctx_shadow_apsk[48*i +: 48];
    end

    // every ring ratio of the field, spread over the carriers
    for (int code = 0; code < (1 << PZL_RING_W); code++) begin
      c     = (code * 5) % NUM_CARRIERS;
      gamma = (code % 2 == 0) ? code : (1 << PZL_RING_W) - code;
      data  = (code % 3 == 0) ? {21'($urandom()), 11'(gamma)} : 32'(gamma);
      apb_write(carrier_address(c, PZL_CREG_RING), data);
      expect_equal("RING write error", last_error, 0);
      expect_equal("RING write stall", last_wait, RING_STALL);
      expected[c] = ring_model(gamma);
      expect_equal("APSK word", ctx_shadow_apsk[48*c +: 48], expected[c]);
      check_ring_accuracy("APSK word", gamma, ctx_shadow_apsk[48*c +: 48]);
      if (code % 64 == 0) begin
        expect_read("RING readback", carrier_address(c, PZL_CREG_RING), 32'(gamma));
        expect_equal("read after RING, no stall", last_wait, 0);
        expect_apsk("other carriers kept", expected);
      end
    end
    expect_apsk("after sweep", expected);
    $display("unit-ctx N=%0d: worst APSK error R1 %f, R2 %f, 1/(2-k_a) %f LSB", NUM_CARRIERS,
             ring_worst[0], ring_worst[1], ring_worst[2]);

    // a stalled write completes 24 cycles after its first access cycle
    c = NUM_CARRIERS - 1;
    apb_write(carrier_address(c, PZL_CREG_STEP), 32'h8800_0000);
    expect_equal("STEP write, no stall", last_wait, 0);
    apb_write(carrier_address(c, PZL_CREG_RING), 32'h000);
    expect_equal("RING zero stall", last_wait, RING_STALL);
    expected[c] = ring_model(0);
    expect_equal("RING zero inner radius", ctx_shadow_apsk[48*c +: 16], 16'h8000);
    expect_equal("RING zero saturates", ctx_shadow_apsk[48*c+32 +: 16], 16'hFFFF);

    // refused RING writes complete at once and change nothing
    apb_access(1'b1, carrier_address(c, PZL_CREG_RING), 32'h100, 4'b0111);
    expect_equal("RING partial strobe refused", last_error, 1);
    expect_equal("RING partial strobe, no stall", last_wait, 0);
    expect_apsk("after partial strobe", expected);

    c = 1;
    enable_carrier(c, 32'h22);
    apb_write(PZL_REG_COMMIT, 32'(1 << c));
    expect_equal("marked commit pending", ctx_pending[c], 1);
    apb_write(carrier_address(c, PZL_CREG_RING), 32'h100);
    expect_equal("RING while pending refused", last_error, 1);
    expect_equal("RING while pending, no stall", last_wait, 0);
    expect_read("RING kept while pending", carrier_address(c, PZL_CREG_RING), 32'(ctx_shadow_ring[11*c +: 11]));
    expect_apsk("after pending refusal", expected);
    for (int unit_index = 0; unit_index < 7; unit_index++) begin
      pulse_report(unit_index, c);
    end
    wait_cycles(2);
    expect_equal("marked commit cleared", ctx_pending[c], 0);
    disable_carrier(c);

    // the constants of a RING write are visible from the cycle after it completes
    apb_write(carrier_address(c, PZL_CREG_RING), 32'h100);
    expect_equal("RING after pending stall", last_wait, RING_STALL);
    expect_equal("unity ring ratio inner", ctx_shadow_apsk[48*c +: 16], 16'h4000);
    expect_equal("unity ring ratio outer", ctx_shadow_apsk[48*c+16 +: 16], 16'h4000);
    expect_equal("unity ring ratio k_a", ctx_shadow_apsk[48*c+32 +: 16], 16'h4000);
    expect_equal("RING effect from t + 1", cycle, last_cycle + 1);
  endtask

  // register aliasing
  logic [15:0] alias_address [$];
  logic [31:0] alias_mask [$];
  logic [31:0] alias_value [$];
  string       alias_name [$];

  task automatic add_alias_register(string name, logic [15:0] address, logic [31:0] mask);
    alias_name.push_back(name);
    alias_address.push_back(address);
    alias_mask.push_back(mask);
    alias_value.push_back(32'h0);
  endtask

  // writable registers and their field masks
  task automatic build_alias_list();
    add_alias_register("AGC", PZL_REG_AGC, 32'h001F_1FFF);
    add_alias_register("LLR_SCALE", PZL_REG_LLR_SCALE, 32'h0000_FFFF);
    add_alias_register("TLOCK", PZL_REG_TLOCK, 32'h000F_FFFF);
    add_alias_register("CLOCK", PZL_REG_CLOCK, 32'h000F_FFFF);
    add_alias_register("RHO_MIN", PZL_REG_RHO_MIN, 32'h0000_FFFF);
    add_alias_register("EST", PZL_REG_EST, 32'h00FF_FFFF);
    add_alias_register("IRQ_ENABLE", PZL_REG_IRQ_ENABLE, 32'h0000_001F);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      add_alias_register($sformatf("CFG %0d", c), carrier_address(c, PZL_CREG_CFG), 32'h0000_00FF);
      add_alias_register($sformatf("STEP %0d", c), carrier_address(c, PZL_CREG_STEP), 32'hFFFF_FFFF);
      add_alias_register($sformatf("TLOOP %0d", c), carrier_address(c, PZL_CREG_TLOOP), 32'h9FFF_1FFF);
      add_alias_register($sformatf("TPULL %0d", c), carrier_address(c, PZL_CREG_TPULL), 32'h00FF_FFFF);
      add_alias_register($sformatf("CLOOP %0d", c), carrier_address(c, PZL_CREG_CLOOP), 32'h1FFF_1FFF);
      add_alias_register($sformatf("CACQ %0d", c), carrier_address(c, PZL_CREG_CACQ), 32'h00FF_1FFF);
      add_alias_register($sformatf("RING %0d", c), carrier_address(c, PZL_CREG_RING), 32'h0000_07FF);
    end
  endtask

  // a pattern whose fields differ from the value the register holds
  function automatic logic [31:0] alias_pattern(int index);
    logic [31:0] pattern;
    pattern = $urandom();
    if ((pattern & alias_mask[index]) == alias_value[index]) pattern = pattern ^ 32'h1;
    return pattern;
  endfunction

  task automatic write_alias_register(int index, logic [31:0] pattern);
    expect_write_ok({alias_name[index], " write"}, alias_address[index], pattern);
    alias_value[index] = pattern & alias_mask[index];
  endtask

  task automatic check_alias_outputs(string what);
    expect_equal({what, ": ctx_agc"}, ctx_agc, alias_value[0]);
    expect_equal({what, ": ctx_llr_scale"}, ctx_llr_scale, alias_value[1]);
    expect_equal({what, ": ctx_tlock"}, ctx_tlock, alias_value[2]);
    expect_equal({what, ": ctx_clock"}, ctx_clock, alias_value[3]);
    expect_equal({what, ": ctx_rho_min"}, ctx_rho_min, alias_value[4]);
    expect_equal({what, ": ctx_est"}, ctx_est, alias_value[5]);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      int base;
      base = 7 + 7 * c;
      expect_equal({what, ": ctx_shadow_cfg"}, ctx_shadow_cfg[32*c +: 32], alias_value[base]);
      expect_equal({what, ": ctx_shadow_step"}, ctx_shadow_step[32*c +: 32], alias_value[base+1]);
      expect_equal({what, ": ctx_shadow_tloop"}, ctx_shadow_tloop[32*c +: 32], alias_value[base+2]);
      expect_equal({what, ": ctx_shadow_tpull"}, ctx_shadow_tpull[24*c +: 24], alias_value[base+3]);
      expect_equal({what, ": ctx_shadow_cloop"}, ctx_shadow_cloop[32*c +: 32], alias_value[base+4]);
      expect_equal({what, ": ctx_shadow_cacq"}, ctx_shadow_cacq[32*c +: 32], alias_value[base+5]);
      expect_equal({what, ": ctx_shadow_ring"}, ctx_shadow_ring[11*c +: 11], alias_value[base+6]);
    end
  endtask

  task automatic check_alias_readback(string what);
    foreach (alias_address[index]) begin
      expect_read({what, ": ", alias_name[index]}, alias_address[index], alias_value[index]);
    end
    expect_read({what, ": COMMIT"}, PZL_REG_COMMIT, 0);
    expect_read({what, ": CTRL"}, PZL_REG_CTRL, 0);
  endtask

  task automatic test_register_aliasing();
    int errors_before;
    build_alias_list();
    expect_equal("no commit pending before the aliasing test", ctx_pending, 0);

    // known pattern in every register
    foreach (alias_address[index]) begin
      write_alias_register(index, alias_pattern(index));
    end
    check_alias_outputs("all written");
    check_alias_readback("all written");

    // one register at a time, every register checked after each write
    errors_before = errors;
    foreach (alias_address[index]) begin
      string what;
      what = $sformatf("after %s", alias_name[index]);
      write_alias_register(index, alias_pattern(index));
      check_alias_outputs(what);
      check_alias_readback(what);
    end
    $display("unit-ctx N=%0d: %0d registers checked for aliasing, %0d errors", NUM_CARRIERS,
             alias_address.size(), errors - errors_before);
    expect_write_ok("IRQ_ENABLE clear", PZL_REG_IRQ_ENABLE, 32'h0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      sent_count[c]      = 0;
      delivered_count[c] = 0;
      missing_count[c]   = 0;
      next_sequence[c]   = '0;
      source_sequence[c] = '0;
    end

    test_reset_values();
    test_access_rules();
    test_readback();
    test_coefficients();
    test_counters();
    test_interrupts();
    test_commit_idle();
    test_commit_marked();
    test_commit_race();
    test_commit_disable();
    test_commit_empty();
    test_fifo_drops();
    test_fifo_random();
    test_sequence_wrap();
    test_ring();
    test_register_aliasing();

    wait_cycles(5);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "FAIL unit-ctx N=%0d: %0d errors in %0d checks", NUM_CARRIERS, errors, checks);
    end
    $display("PASS unit-ctx N=%0d: %0d checks", NUM_CARRIERS, checks);
    $finish;
  end

  initial begin
    #2000000000;
    $fatal(1, "FAIL unit-ctx N=%0d: watchdog", NUM_CARRIERS);
  end

endmodule
