module pzl_top_checker #(
    parameter NUM_CARRIERS = 32
) (
    input wire                            clk,
    input wire                            rst_n_sync,
    input wire                            s_axis_tready,
    input wire                            psel,
    input wire                            penable,
    input wire                            pwrite,
    input wire [                    15:0] paddr,
    input wire                            pready,
    input wire                            pslverr,
    input wire                            m_axis_tvalid,
    input wire                            m_axis_tready,
    input wire [                    63:0] m_axis_tdata,
    input wire                            irq,
    input wire                            ing_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] ing_slot,
    input wire                            mf_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] mf_slot,
    input wire                            ted_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] ted_slot,
    input wire                            cpr_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] cpr_slot,
    input wire                            dmp_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input wire [        NUM_CARRIERS-1:0] ctx_pending,
    input wire [        NUM_CARRIERS-1:0] itp_owed
);

  `include "pzl_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SAMPLE_SPACING = NUM_CARRIERS;
  localparam SYMBOL_SPACING = 2 * NUM_CARRIERS;
  localparam RING_STALL_CYCLES = 24;
  localparam AGE_W = 16;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  wire [PZL_LLR_W-1:0] llr1 = m_axis_tdata[PZL_BEAT_LLR1_LSB+:PZL_LLR_W];
  wire [PZL_LLR_W-1:0] llr2 = m_axis_tdata[PZL_BEAT_LLR2_LSB+:PZL_LLR_W];
  wire [PZL_LLR_W-1:0] llr3 = m_axis_tdata[PZL_BEAT_LLR3_LSB+:PZL_LLR_W];
  wire [PZL_BEAT_HARD_W-1:0] hard = m_axis_tdata[PZL_BEAT_HARD_LSB+:PZL_BEAT_HARD_W];
  wire [1:0] modulation = m_axis_tdata[PZL_BEAT_MOD_LSB+:2];
  wire [PZL_BEAT_CARRIER_W-1:0] carrier = m_axis_tdata[PZL_BEAT_CARRIER_LSB+:PZL_BEAT_CARRIER_W];

  // per-carrier token ages on the sample and symbol paths
  reg [AGE_W-1:0] ing_age[NUM_CARRIERS];
  reg [AGE_W-1:0] mf_age[NUM_CARRIERS];
  reg [AGE_W-1:0] ted_age[NUM_CARRIERS];
  reg [AGE_W-1:0] cpr_age[NUM_CARRIERS];
  reg [AGE_W-1:0] dmp_age[NUM_CARRIERS];

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      for (int carrier_index = 0; carrier_index < NUM_CARRIERS; carrier_index++) begin
        ing_age[carrier_index] <= AGE_MAX;
        mf_age[carrier_index]  <= AGE_MAX;
        ted_age[carrier_index] <= AGE_MAX;
        cpr_age[carrier_index] <= AGE_MAX;
        dmp_age[carrier_index] <= AGE_MAX;
      end
    end else begin
      for (int carrier_index = 0; carrier_index < NUM_CARRIERS; carrier_index++) begin
        if (ing_age[carrier_index] != AGE_MAX) ing_age[carrier_index] <= ing_age[carrier_index] + 1'b1;
        if (mf_age[carrier_index] != AGE_MAX) mf_age[carrier_index] <= mf_age[carrier_index] + 1'b1;
        if (ted_age[carrier_index] != AGE_MAX) ted_age[carrier_index] <= ted_age[carrier_index] + 1'b1;
        if (cpr_age[carrier_index] != AGE_MAX) cpr_age[carrier_index] <= cpr_age[carrier_index] + 1'b1;
        if (dmp_age[carrier_index] != AGE_MAX) dmp_age[carrier_index] <= dmp_age[carrier_index] + 1'b1;
      end
      if (ing_valid) ing_age[ing_slot] <= 1;
      if (mf_valid) mf_age[mf_slot] <= 1;
      if (ted_valid) ted_age[ted_slot] <= 1;
      if (cpr_valid) cpr_age[cpr_slot] <= 1;
      if (dmp_valid) dmp_age[dmp_slot] <= 1;
    end
  end

  // ring-ratio write stall length
  wire       ring_write = psel && penable && pwrite && (paddr >= PZL_CARRIER_BASE) &&
                          (paddr < PZL_CARRIER_BASE + PZL_CARRIER_STRIDE * NUM_CARRIERS) &&
                          (paddr[5:2] == PZL_CREG_RING[5:2]);
  reg  [5:0] stall_cycles;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      stall_cycles <= 6'd0;
    end else if (psel && penable && !pready) begin
      stall_cycles <= stall_cycles + 1'b1;
    end else begin
      stall_cycles <= 6'd0;
    end
  end

  // outputs held low during the internal reset
  pzl_top_quiet_in_reset :
  assert property (@(posedge clk) !rst_n_sync |-> !s_axis_tready && !pready && !m_axis_tvalid && !irq);

  pzl_top_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n_sync) $past(rst_n_sync) |-> s_axis_tready);

  // output stream
  pzl_top_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata));

  pzl_top_beat_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axis_tvalid |-> (m_axis_tdata[55:49] == 7'd0) && (m_axis_tdata[63:61] == 3'd0));

  pzl_top_beat_carrier_range :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axis_tvalid |-> (int'(carrier) < NUM_CARRIERS));

  pzl_top_beat_unused_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axis_tvalid |->
        (modulation == PZL_MOD_16APSK || (llr3 == '0 && hard[3] == 1'b0)) &&
        (modulation == PZL_MOD_16APSK || modulation == PZL_MOD_8PSK || (llr2 == '0 && hard[2] == 1'b0)) &&
        (modulation != PZL_MOD_BPSK || (llr1 == '0 && hard[1] == 1'b0)));

  // apb completion
  pzl_top_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      psel && penable && !pready |-> ring_write);

  pzl_top_apb_ring_stall :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      psel && penable && !pready |-> stall_cycles < RING_STALL_CYCLES);

  pzl_top_apb_ring_complete :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      ring_write && pready && !pslverr |-> stall_cycles == RING_STALL_CYCLES);

  pzl_top_apb_ring_refused :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      ring_write && pready && pslverr |-> stall_cycles == 6'd0);

  // token spacing per carrier
  pzl_top_ing_spacing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      ing_valid |-> ing_age[ing_slot] >= SAMPLE_SPACING);

  pzl_top_mf_spacing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      mf_valid |-> mf_age[mf_slot] >= SAMPLE_SPACING);

  pzl_top_ted_spacing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      ted_valid |-> ted_age[ted_slot] >= SYMBOL_SPACING);

  pzl_top_cpr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cpr_valid |-> cpr_age[cpr_slot] >= SYMBOL_SPACING);

  pzl_top_dmp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dmp_valid |-> dmp_age[dmp_slot] >= SYMBOL_SPACING);

  // the shadows may change once pending falls, so no owed active row may be left
  reg [NUM_CARRIERS-1:0] pending_q;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      pending_q <= '0;
    end else begin
      pending_q <= ctx_pending;
    end
  end

  pzl_top_itp_owed_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      (pending_q & ~ctx_pending & itp_owed) == '0);

endmodule

bind pzl_demod pzl_top_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_top_checker (
    .clk          (clk),
    .rst_n_sync   (rst_n_sync),
    .s_axis_tready(s_axis_tready),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pready       (pready),
    .pslverr      (pslverr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .irq          (irq),
    .ing_valid    (ing_valid),
    .ing_slot     (ing_slot),
    .mf_valid     (mf_valid),
    .mf_slot      (mf_slot),
    .ted_valid    (ted_valid),
    .ted_slot     (ted_slot),
    .cpr_valid    (cpr_valid),
    .cpr_slot     (cpr_slot),
    .dmp_valid    (dmp_valid),
    .dmp_slot     (dmp_slot),
    .ctx_pending  (ctx_pending),
    .itp_owed     (u_interp.u_cfg_load.owed)
);

bind pzl_demod pzl_pre_token_checker #(
    .SLOT_W($clog2(NUM_CARRIERS))
) u_pzl_mf_pre_checker (
    .clk      (clk),
    .rst_n    (rst_n_sync),
    .pre_valid(mf_pre_valid),
    .pre_slot (mf_pre_slot),
    .valid    (mf_valid),
    .slot     (mf_slot)
);

bind pzl_demod pzl_pre_token_checker #(
    .SLOT_W($clog2(NUM_CARRIERS))
) u_pzl_itp_pre_checker (
    .clk      (clk),
    .rst_n    (rst_n_sync),
    .pre_valid(itp_pre_valid),
    .pre_slot (itp_pre_slot),
    .valid    (itp_valid),
    .slot     (itp_slot)
);

bind pzl_demod pzl_pre_token_checker #(
    .SLOT_W($clog2(NUM_CARRIERS))
) u_pzl_ted_pre_checker (
    .clk      (clk),
    .rst_n    (rst_n_sync),
    .pre_valid(ted_pre_valid),
    .pre_slot (ted_pre_slot),
    .valid    (ted_valid),
    .slot     (ted_slot)
);

bind pzl_demod pzl_pre_token_checker #(
    .SLOT_W($clog2(NUM_CARRIERS))
) u_pzl_cpr_pre_checker (
    .clk      (clk),
    .rst_n    (rst_n_sync),
    .pre_valid(cpr_pre_valid),
    .pre_slot (cpr_pre_slot),
    .valid    (cpr_valid),
    .slot     (cpr_slot)
);
