module pzl_ctx_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic                                          clk,
    input logic                                          rst_n,

    // apb
    input logic                                          psel,
    input logic                                          penable,
    input logic                                          pwrite,
    input logic [15:0]                                   paddr,
    input logic [3:0]                                    pstrb,
    input logic [31:0]                                   prdata,
    input logic                                          pready,
    input logic                                          pslverr,

    // output stream
    input logic                                          m_axis_tvalid,
    input logic                                          m_axis_tready,
    input logic [63:0]                                   m_axis_tdata,

    // commit
    input logic                                          ctx_commit_write,
    input logic [NUM_CARRIERS-1:0]                       ctx_commit_data,
    input logic [32*NUM_CARRIERS-1:0]                    ctx_shadow_cfg,
    input logic [48*NUM_CARRIERS-1:0]                    ctx_shadow_apsk,
    input logic [NUM_CARRIERS-1:0]                       ctx_pending,
    input logic [NUM_CARRIERS-1:0]                       ctx_mark_pending,
    input logic [NUM_CARRIERS-1:0]                       ctx_direct_apply,
    input logic                                          ctx_align_hold,
    input logic [NUM_CARRIERS-1:0]                       ctx_carrier_idle,
    input logic [NUM_CARRIERS-1:0]                       ing_active_enable,
    input logic                                          ing_idle,

    // fifo internals
    input logic                                          write_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0]               write_slot,
    input logic                                          write_store,
    input logic [48:0]                                   write_data,
    input logic [$clog2(NUM_CARRIERS)+3:0]               write_address,
    input logic                                          read_issue,
    input logic [$clog2(NUM_CARRIERS)-1:0]               read_slot,
    input logic [$clog2(NUM_CARRIERS)+3:0]               read_address,
    input logic [5*NUM_CARRIERS-1:0]                     fifo_count,
    input logic                                          word_rd_en,
    input logic [$clog2(NUM_CARRIERS)-1:0]               word_rd_addr,
    input logic                                          word_wr_en,
    input logic [$clog2(NUM_CARRIERS)-1:0]               word_wr_addr
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam SLOT_W     = $clog2(NUM_CARRIERS);
  localparam K_A        = PZL_MARK_LEAD / NUM_CARRIERS + 1;
  localparam LOAD_LAG = 2 * NUM_CARRIERS;
  localparam BOUND_IDLE = 2 + LOAD_LAG;
  localparam BOUND_DRAINING = 2 + PZL_DRAIN_CYCLES + LOAD_LAG;
  localparam BOUND_MARKED   = 8 * NUM_CARRIERS + PZL_DRAIN_CYCLES - PZL_MARK_LEAD + LOAD_LAG;
  localparam BOUND_DISABLE  = (8 + K_A) * NUM_CARRIERS + PZL_DRAIN_CYCLES - PZL_MARK_LEAD + LOAD_LAG;
  localparam BUDGET_W   = 16;

  // apb protocol
  wire access = psel && penable && pready;

  // ring-ratio stall
  wire [15:0] carrier_offset = paddr - PZL_CARRIER_BASE;
  wire [5:0]  ring_carrier   = carrier_offset[11:6];
  wire        ring_address   = (paddr >= PZL_CARRIER_BASE)
                               && (32'(paddr) < 32'(PZL_CARRIER_BASE) + PZL_CARRIER_STRIDE * NUM_CARRIERS)
                               && (paddr[5:2] == PZL_CREG_RING[5:2]);
  wire        ring_write     = psel && penable && pwrite && ring_address;
  wire        ring_accepted  = ring_write && pstrb == 4'hF && !ctx_pending[ring_carrier[SLOT_W-1:0]];
  logic [5:0] stall_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cycles <= '0;
    end else if (psel && penable && !pready) begin
      stall_cycles <= stall_cycles + 1'b1;
    end else begin
      stall_cycles <= '0;
    end
  end

  a_ring_stall_only_accepted: assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |-> ring_accepted && 32'(stall_cycles) < PZL_CTX_RING_STALL);
  a_ring_stall_length: assert property (@(posedge clk) disable iff (!rst_n)
      access && ring_write && !pslverr |-> 32'(stall_cycles) == PZL_CTX_RING_STALL);
  a_ring_refused_at_once: assert property (@(posedge clk) disable iff (!rst_n)
      access && pslverr |-> stall_cycles == 6'd0);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_apsk
    a_apsk_only_from_ring: assert property (@(posedge clk) disable iff (!rst_n)
        !(access && ring_write && !pslverr && 32'(ring_carrier) == c)
        |=> $stable(ctx_shadow_apsk[48*c +: 48]));
  end

  a_apb_ready_after_reset: assert property (@(posedge clk) rst_n && !ring_write |-> pready);
  a_apb_error_in_access: assert property (@(posedge clk) disable iff (!rst_n)
      pslverr |-> access);
  a_apb_read_data_zero: assert property (@(posedge clk) disable iff (!rst_n)
      !(access && !pwrite && !pslverr) |-> prdata == 32'd0);

  // output stream
  a_axis_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata));
  a_axis_reserved_zero: assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tdata[63:61] == 3'd0 && m_axis_tdata[55:49] == 7'd0
                        && 32'(m_axis_tdata[60:56]) < NUM_CARRIERS);
  a_axis_reset: assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // fifo bounds
  wire [4:0] write_count = fifo_count[5*write_slot +: 5];
  wire [4:0] read_count  = fifo_count[5*read_slot +: 5];

  a_fifo_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
      write_store |-> 32'(write_count) < PZL_FIFO_DEPTH);
  a_fifo_drop_only_full: assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_store |-> 32'(write_count) == PZL_FIFO_DEPTH);
  a_fifo_no_underflow: assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> read_count != 5'd0);
  a_fifo_ram_address_apart: assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && write_store |-> read_address != write_address);

  // sequence numbers and drop flags, modelled per carrier
  logic [PZL_SEQ_W-1:0] sequence_model [NUM_CARRIERS];
  logic                 dropped_model  [NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        sequence_model[c] <= '0;
        dropped_model[c]  <= 1'b0;
      end
    end else if (write_valid) begin
      sequence_model[write_slot] <= sequence_model[write_slot] + 1'b1;
      dropped_model[write_slot]  <= !write_store;
    end
  end

  // write word read-modify-write, the write lands before the carrier's next read
  logic [NUM_CARRIERS-1:0] word_write_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_write_owed <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (word_rd_en && 32'(word_rd_addr) == c) begin
          word_write_owed[c] <= 1'b1;
        end else if (word_wr_en && 32'(word_wr_addr) == c) begin
          word_write_owed[c] <= 1'b0;
        end
      end
    end
  end

  a_word_rmw_spacing: assert property (@(posedge clk) disable iff (!rst_n)
      word_rd_en |-> !word_write_owed[word_rd_addr]);
  a_word_write_read: assert property (@(posedge clk) disable iff (!rst_n)
      word_wr_en |-> word_write_owed[word_wr_addr]);

  a_sequence_step: assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_data[PZL_BEAT_SEQ_LSB +: PZL_SEQ_W] == sequence_model[write_slot]);
  a_drop_flag: assert property (@(posedge clk) disable iff (!rst_n)
      write_store |-> write_data[PZL_BEAT_DROP_BIT] == dropped_model[write_slot]);

  // empty pipeline, counted from ing_idle
  logic [8:0] idle_run;
  wire        pipeline_empty = 32'(idle_run) >= PZL_DRAIN_CYCLES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run <= '0;
    end else if (!ing_idle) begin
      idle_run <= '0;
    end else if (!pipeline_empty) begin
      idle_run <= idle_run + 1'b1;
    end
  end

  // alignment hold
  a_hold_after_apply: assert property (@(posedge clk) disable iff (!rst_n)
      |ctx_direct_apply |-> ctx_align_hold ##1 ctx_align_hold ##1 ctx_align_hold);
  a_hold_only_after_apply: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_align_hold |-> |ctx_direct_apply || $past(|ctx_direct_apply)
                         || $past(|ctx_direct_apply, 2));

  // stopped input over the mark lead
  logic [PZL_MARK_LEAD-1:0] idle_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_history <= '0;
    end else begin
      idle_history <= {idle_history[PZL_MARK_LEAD-2:0], ing_idle};
    end
  end

  // bit k of the window is ing_idle in cycle t - k, and a realignment is the first cycle of
  // flowing input after a stopped one
  wire [PZL_MARK_LEAD:0]   idle_window  = {idle_history, ing_idle};
  wire [PZL_MARK_LEAD-1:0] idle_lead    = idle_window[PZL_MARK_LEAD-1:0];
  wire [PZL_MARK_LEAD-1:0] realign_lead = ~idle_window[PZL_MARK_LEAD-1:0]
                                          & idle_window[PZL_MARK_LEAD:1];
  wire                     realign      = !ing_idle && idle_history[0];
  wire [BUDGET_W-1:0]      lead_extension =
      BUDGET_W'($countones(idle_lead))
      + BUDGET_W'(NUM_CARRIERS) * BUDGET_W'($countones(realign_lead));

  // pending and direct apply per carrier
  wire [NUM_CARRIERS-1:0] commit_bits = ctx_commit_write ? ctx_commit_data : '0;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    wire shadow_enable = ctx_shadow_cfg[32*c+PZL_CFG_ENABLE_BIT];

    a_pending_set: assert property (@(posedge clk) disable iff (!rst_n)
        commit_bits[c] && !ctx_pending[c] |=> ctx_pending[c]);
    a_pending_only_from_commit: assert property (@(posedge clk) disable iff (!rst_n)
        !ctx_pending[c] && !commit_bits[c] |=> !ctx_pending[c]);
    // cycles left of the load window after a direct apply
    logic [$clog2(LOAD_LAG+1)-1:0] loading;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loading <= '0;
      end else if (ctx_direct_apply[c]) begin
        loading <= ($clog2(LOAD_LAG+1))'(LOAD_LAG);
      end else if (loading != '0) begin
        loading <= loading - 1'b1;
      end
    end

    a_direct_apply_qualified: assert property (@(posedge clk) disable iff (!rst_n)
        ctx_direct_apply[c] |-> ctx_pending[c] && $past(ctx_pending[c]) && loading == '0
                                && (ctx_carrier_idle[c] || pipeline_empty));
    a_direct_apply_first_cycle: assert property (@(posedge clk) disable iff (!rst_n)
        ctx_pending[c] && $past(ctx_pending[c]) && loading == '0 && !$past(ctx_direct_apply[c])
        && (ctx_carrier_idle[c] || pipeline_empty) |-> ctx_direct_apply[c]);
    a_direct_apply_holds: assert property (@(posedge clk) disable iff (!rst_n)
        loading != '0 |-> ctx_pending[c] && !ctx_mark_pending[c]);

    // a |=> antecedent on a signal of this generate block is evaluated in instance 0 for every
    // carrier by Verilator 5.052, so the end of the window is registered and checked with |->
    logic load_ended;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_ended <= 1'b0;
      end else begin
        load_ended <= loading == 1;
      end
    end

    a_direct_apply_clears: assert property (@(posedge clk) disable iff (!rst_n)
        load_ended |-> !ctx_pending[c]);
    a_idle_not_enabled: assert property (@(posedge clk) disable iff (!rst_n)
        ctx_carrier_idle[c] |-> !ing_active_enable[c]);

    // pending age, and the extension of the marked bounds by stopped input
    typedef enum logic [1:0] {
      KIND_IDLE,
      KIND_DRAINING,
      KIND_MARKED,
      KIND_DISABLE
    } kind_t;

    kind_t               kind;
    logic [BUDGET_W-1:0] age;
    logic [BUDGET_W-1:0] extension;
    logic [BUDGET_W-1:0] bound;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kind      <= KIND_IDLE;
        age       <= '0;
        extension <= '0;
      end else if (commit_bits[c] && !ctx_pending[c]) begin
        age       <= BUDGET_W'(1);
        extension <= lead_extension;
        if (ctx_carrier_idle[c]) begin
          kind <= KIND_IDLE;
        end else if (!ing_active_enable[c]) begin
          kind <= KIND_DRAINING;
        end else if (shadow_enable) begin
          kind <= KIND_MARKED;
        end else begin
          kind <= KIND_DISABLE;
        end
      end else if (ctx_pending[c]) begin
        age <= age + 1'b1;
        if (ing_idle) begin
          extension <= extension + 1'b1;
        end else if (realign) begin
          extension <= extension + BUDGET_W'(NUM_CARRIERS);
        end
      end
    end

    always_comb begin
      case (kind)
        KIND_IDLE:     bound = BUDGET_W'(BOUND_IDLE);
        KIND_DRAINING: bound = BUDGET_W'(BOUND_DRAINING);
        KIND_MARKED:   bound = BUDGET_W'(BOUND_MARKED) + extension;
        default:       bound = BUDGET_W'(BOUND_DISABLE) + extension;
      endcase
    end

    a_pending_bound: assert property (@(posedge clk) disable iff (!rst_n)
        ctx_pending[c] |-> age <= bound);
  end

endmodule

bind pzl_ctx pzl_ctx_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_ctx_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .ctx_commit_write (ctx_commit_write),
    .ctx_commit_data  (ctx_commit_data),
    .ctx_shadow_cfg   (ctx_shadow_cfg),
    .ctx_shadow_apsk  (ctx_shadow_apsk),
    .ctx_pending      (ctx_pending),
    .ctx_mark_pending (ctx_mark_pending),
    .ctx_direct_apply (ctx_direct_apply),
    .ctx_align_hold   (ctx_align_hold),
    .ctx_carrier_idle (ctx_carrier_idle),
    .ing_active_enable(ing_active_enable),
    .ing_idle         (ing_idle),
    .write_valid      (u_egress.valid_s0),
    .write_slot       (u_egress.slot_s0),
    .write_store      (u_egress.store_s0),
    .write_data       (u_egress.write_data_s0),
    .write_address    (u_egress.write_address_s0),
    .read_issue       (u_egress.issue),
    .read_slot        (u_egress.grant_index),
    .read_address     (u_egress.read_address),
    .fifo_count       (u_egress.count_flat),
    .word_rd_en       (u_egress.u_write_word.rd_en),
    .word_rd_addr     (u_egress.u_write_word.rd_addr),
    .word_wr_en       (u_egress.u_write_word.wr_en),
    .word_wr_addr     (u_egress.u_write_word.wr_addr)
);
