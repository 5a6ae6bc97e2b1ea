module pzl_ctx_stats #(
    parameter NUM_CARRIERS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,

    // events
    input  wire                            ing_gap_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ing_gap_slot,
    input  wire                            ing_slot_error,
    input  wire                            ctx_drop_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ctx_drop_slot,
    input  wire [NUM_CARRIERS-1:0]         ted_lock,
    input  wire [NUM_CARRIERS-1:0]         cpr_lock,
    input  wire [NUM_CARRIERS-1:0]         ing_active_enable,

    // register writes
    input  wire                            ctx_slot_errors_clear,
    input  wire                            ctx_gaps_clear,
    input  wire                            ctx_drops_clear,
    input  wire [$clog2(NUM_CARRIERS)-1:0] ctx_clear_slot,
    input  wire                            ctx_irq_status_write,
    input  wire                            ctx_irq_enable_write,
    input  wire [4:0]                      ctx_irq_write_data,

    output reg  [15:0]                     ctx_slot_errors,
    output wire [16*NUM_CARRIERS-1:0]      ctx_gaps,
    output wire [16*NUM_CARRIERS-1:0]      ctx_drops,
    output reg  [4:0]                      ctx_irq_status,
    output reg  [4:0]                      ctx_irq_enable,
    output reg                             irq
);

  `include "pzl_defs.vh"

  localparam [PZL_CNT_W-1:0] COUNT_MAX = {PZL_CNT_W{1'b1}};
  localparam [PZL_CNT_W-1:0] COUNT_ONE = 1;

  // shared saturating increments, at most one gap and one drop per cycle
  wire [PZL_CNT_W-1:0] gap_count;
  wire [PZL_CNT_W-1:0] drop_count;
  wire [PZL_CNT_W-1:0] gap_next;
  wire [PZL_CNT_W-1:0] drop_next;
  wire [PZL_CNT_W-1:0] slot_error_next;

  assign gap_count       = ctx_gaps[PZL_CNT_W*ing_gap_slot +: PZL_CNT_W];
  assign drop_count      = ctx_drops[PZL_CNT_W*ctx_drop_slot +: PZL_CNT_W];
  assign gap_next        = (gap_count == COUNT_MAX) ? COUNT_MAX : gap_count + 1'b1;
  assign drop_next       = (drop_count == COUNT_MAX) ? COUNT_MAX : drop_count + 1'b1;
  assign slot_error_next = (ctx_slot_errors == COUNT_MAX) ? COUNT_MAX : ctx_slot_errors + 1'b1;

  // per-carrier counters
  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_counter
      wire                 gap_event;
      wire                 drop_event;
      wire                 gap_clear;
      wire                 drop_clear;
      reg  [PZL_CNT_W-1:0] gaps_q;
      reg  [PZL_CNT_W-1:0] drops_q;

      assign gap_event  = ing_gap_valid && (ing_gap_slot == c);
      assign drop_event = ctx_drop_valid && (ctx_drop_slot == c);
      assign gap_clear  = ctx_gaps_clear && (ctx_clear_slot == c);
      assign drop_clear = ctx_drops_clear && (ctx_clear_slot == c);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gaps_q  <= {PZL_CNT_W{1'b0}};
          drops_q <= {PZL_CNT_W{1'b0}};
        end else begin
          if (gap_clear) begin
            gaps_q <= gap_event ? COUNT_ONE : {PZL_CNT_W{1'b0}};
          end else if (gap_event) begin
            gaps_q <= gap_next;
          end
          if (drop_clear) begin
            drops_q <= drop_event ? COUNT_ONE : {PZL_CNT_W{1'b0}};
          end else if (drop_event) begin
            drops_q <= drop_next;
          end
        end
      end

      assign ctx_gaps[PZL_CNT_W*c +: PZL_CNT_W]  = gaps_q;
      assign ctx_drops[PZL_CNT_W*c +: PZL_CNT_W] = drops_q;
    end
  endgenerate

  // slot errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_slot_errors <= {PZL_CNT_W{1'b0}};
    end else if (ctx_slot_errors_clear) begin
      ctx_slot_errors <= ing_slot_error ? COUNT_ONE : {PZL_CNT_W{1'b0}};
    end else if (ing_slot_error) begin
      ctx_slot_errors <= slot_error_next;
    end
  end

  // lock loss
  reg  [NUM_CARRIERS-1:0] ted_lock_q;
  reg  [NUM_CARRIERS-1:0] cpr_lock_q;
  wire                    tlock_loss;
  wire                    clock_loss;

  assign tlock_loss = |(ted_lock_q & ~ted_lock & ing_active_enable);
  assign clock_loss = |(cpr_lock_q & ~cpr_lock & ing_active_enable);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_lock_q <= {NUM_CARRIERS{1'b0}};
      cpr_lock_q <= {NUM_CARRIERS{1'b0}};
    end else begin
      ted_lock_q <= ted_lock;
      cpr_lock_q <= cpr_lock;
    end
  end

  // interrupt status and level
  reg [PZL_IRQ_W-1:0] irq_event;
  reg [PZL_IRQ_W-1:0] irq_status_d;
  reg [PZL_IRQ_W-1:0] irq_enable_d;

  always @(*) begin
    irq_event = {PZL_IRQ_W{1'b0}};
    irq_event[PZL_IRQ_SLOT_ERROR_BIT] = ing_slot_error;
    irq_event[PZL_IRQ_DROP_BIT]       = ctx_drop_valid;
    irq_event[PZL_IRQ_GAP_BIT]        = ing_gap_valid;
    irq_event[PZL_IRQ_TLOCK_LOSS_BIT] = tlock_loss;
    irq_event[PZL_IRQ_CLOCK_LOSS_BIT] = clock_loss;

    irq_status_d = ctx_irq_status;
    if (ctx_irq_status_write) begin
      irq_status_d = irq_status_d & ~ctx_irq_write_data;
    end
    irq_status_d = irq_status_d | irq_event;

    irq_enable_d = ctx_irq_enable_write ? ctx_irq_write_data : ctx_irq_enable;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_irq_status <= {PZL_IRQ_W{1'b0}};
      ctx_irq_enable <= {PZL_IRQ_W{1'b0}};
      irq            <= 1'b0;
    end else begin
      ctx_irq_status <= irq_status_d;
      ctx_irq_enable <= irq_enable_d;
      irq            <= |(irq_status_d & irq_enable_d);
    end
  end

endmodule
