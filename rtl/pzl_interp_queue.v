module pzl_interp_queue (
    clk,
    rst_n,
    ted_corr_valid,
    ted_corr_slot,
    ted_corr_value,
    ted_corr_target,
    valid_s0,
    slot_s0,
    first_s0,
    valid_s1,
    slot_s1,
    first_s1,
    scnt_s1,
    hit_s1,
    head_value_s1
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_interp_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam POINTER_W = PZL_ITP_COUNT_W;
  localparam DEPTH = NUM_CARRIERS * PZL_CORR_QUEUE;
  localparam INDEX_W = SLOT_W + PZL_ITP_QUEUE_AW;

  localparam [POINTER_W-1:0] QUEUE_FULL = PZL_CORR_QUEUE;
  localparam [POINTER_W-1:0] POINTER_ONE = 1;
  localparam [NUM_CARRIERS-1:0] ONE_HOT_BASE = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire ted_corr_valid;
  input wire [SLOT_W-1:0] ted_corr_slot;
  input wire [PZL_STEP_W-1:0] ted_corr_value;
  input wire [PZL_SCNT_W-1:0] ted_corr_target;

  input wire valid_s0;
  input wire [SLOT_W-1:0] slot_s0;
  input wire first_s0;
  input wire valid_s1;
  input wire [SLOT_W-1:0] slot_s1;
  input wire first_s1;
  input wire [PZL_SCNT_W-1:0] scnt_s1;

  output wire hit_s1;
  output wire [PZL_STEP_W-1:0] head_value_s1;

  genvar carrier;

  // correction input register
  reg push_valid;
  reg [SLOT_W-1:0] push_slot;
  reg [PZL_STEP_W-1:0] push_value;
  reg [PZL_SCNT_W-1:0] push_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= ted_corr_valid;
    end
  end

  always @(posedge clk) begin
    if (ted_corr_valid) begin
      push_slot   <= ted_corr_slot;
      push_value  <= ted_corr_value;
      push_target <= ted_corr_target;
    end
  end

  // the tail belongs to the push side and the head to the nco side
  reg [POINTER_W-1:0] queue_head[0:NUM_CARRIERS-1];
  reg [POINTER_W-1:0] queue_tail[0:NUM_CARRIERS-1];

  // append
  wire [POINTER_W-1:0] push_tail = queue_tail[push_slot];
  wire [POINTER_W-1:0] push_count = push_tail - queue_head[push_slot];
  wire push_full = push_count == QUEUE_FULL;
  wire push_accept = push_valid & ~push_full;
  wire [INDEX_W-1:0] push_index = {push_slot, push_tail[PZL_ITP_QUEUE_AW-1:0]};
  wire [PZL_ITP_ENTRY_W-1:0] push_entry = {push_target, push_value};
  wire [NUM_CARRIERS-1:0] push_select =
      push_accept ? (ONE_HOT_BASE << push_slot) : {NUM_CARRIERS{1'b0}};

  // head read one stage ahead of the compare
  wire [POINTER_W-1:0] head_s0 = queue_head[slot_s0];
  wire [POINTER_W-1:0] count_s0 = queue_tail[slot_s0] - head_s0;
  wire stored_s0 = count_s0 != {POINTER_W{1'b0}};
  wire read_s0 = valid_s0 & ~first_s0 & stored_s0;
  wire [INDEX_W-1:0] read_index_s0 = {slot_s0, head_s0[PZL_ITP_QUEUE_AW-1:0]};

  // An append to an empty queue in the read cycle writes the row the head points at. The
  // array cannot return it, so the entry is forwarded from the push register instead.
  wire bypass_s0 = ~stored_s0 & push_accept & (push_slot == slot_s0);

  reg nonempty_s1;
  reg bypass_s1;
  reg [PZL_ITP_ENTRY_W-1:0] bypass_entry_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_s1 <= 1'b0;
      bypass_s1   <= 1'b0;
    end else if (valid_s0) begin
      nonempty_s1 <= stored_s0 | bypass_s0;
      bypass_s1   <= bypass_s0;
    end
  end

  always @(posedge clk) begin
    if (bypass_s0) begin
      bypass_entry_s1 <= push_entry;
    end
  end

  // entries
  wire [PZL_ITP_ENTRY_W-1:0] read_entry_s1;

  pzl_ram_1r1w #(
      .WIDTH(PZL_ITP_ENTRY_W),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk    (clk),
      .rd_en  (read_s0),
      .rd_addr(read_index_s0),
      .rd_data(read_entry_s1),
      .wr_en  (push_accept),
      .wr_addr(push_index),
      .wr_data(push_entry)
  );

  // head compare at the sample's count
  wire [PZL_ITP_ENTRY_W-1:0] head_entry_s1 = bypass_s1 ? bypass_entry_s1 : read_entry_s1;

  wire [PZL_SCNT_W-1:0] head_target_s1 = head_entry_s1[PZL_ITP_ENTRY_W-1:PZL_STEP_W];

  assign head_value_s1 = head_entry_s1[PZL_STEP_W-1:0];
  assign hit_s1 = valid_s1 & ~first_s1 & nonempty_s1 & (head_target_s1 == scnt_s1);

  wire [NUM_CARRIERS-1:0] pop_select =
      hit_s1 ? (ONE_HOT_BASE << slot_s1) : {NUM_CARRIERS{1'b0}};
  wire [NUM_CARRIERS-1:0] clear_select =
      (valid_s1 & first_s1) ? (ONE_HOT_BASE << slot_s1) : {NUM_CARRIERS{1'b0}};

  // pointers, first empties the queue including an append in the same cycle
  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_pointer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_tail[carrier] <= {POINTER_W{1'b0}};
        end else if (push_select[carrier]) begin
          queue_tail[carrier] <= queue_tail[carrier] + POINTER_ONE;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_head[carrier] <= {POINTER_W{1'b0}};
        end else if (clear_select[carrier]) begin
          queue_head[carrier] <=
              push_select[carrier] ? (queue_tail[carrier] + POINTER_ONE) : queue_tail[carrier];
        end else if (pop_select[carrier]) begin
          queue_head[carrier] <= queue_head[carrier] + POINTER_ONE;
        end
      end
    end
  endgenerate

endmodule
