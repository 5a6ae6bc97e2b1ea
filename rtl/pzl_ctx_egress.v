module pzl_ctx_egress #(
    parameter NUM_CARRIERS = 32,
    parameter FIFO_DEPTH   = 16,
    parameter SEQ_WIDTH    = 16
) (
    input  wire                            clk,
    input  wire                            rst_n,

    // demapped symbols
    input  wire                            dmp_valid,
    input  wire [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input  wire                            dmp_apply,
    input  wire [23:0]                     dmp_llr,
    input  wire [3:0]                      dmp_hard,
    input  wire [1:0]                      dmp_mod,
    input  wire                            dmp_tlock,
    input  wire                            dmp_clock,

    // events
    output reg                             ctx_drop_valid,
    output reg  [$clog2(NUM_CARRIERS)-1:0] ctx_drop_slot,
    output reg                             ctx_fifo_applied_valid,
    output reg  [$clog2(NUM_CARRIERS)-1:0] ctx_fifo_applied_slot,

    // output stream
    output wire                            m_axis_tvalid,
    input  wire                            m_axis_tready,
    output wire [63:0]                     m_axis_tdata
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  // fifo depth must be a power of two, the pointers wrap
  localparam SLOT_W    = $clog2(NUM_CARRIERS);
  localparam FIFO_AW   = $clog2(FIFO_DEPTH);
  localparam COUNT_W   = FIFO_AW + 1;
  localparam FIFO_W    = 1 + SEQ_WIDTH + PZL_CTX_TOKEN_W;
  localparam ADDR_W    = SLOT_W + FIFO_AW;
  localparam RAM_DEPTH = NUM_CARRIERS * FIFO_DEPTH;
  localparam [COUNT_W-1:0] COUNT_FULL = FIFO_DEPTH;

  // input register
  reg                       valid_s0;
  reg  [SLOT_W-1:0]         slot_s0;
  reg                       apply_s0;
  reg  [PZL_CTX_TOKEN_W-1:0] token_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      slot_s0  <= {SLOT_W{1'b0}};
      apply_s0 <= 1'b0;
    end else begin
      valid_s0 <= dmp_valid;
      if (dmp_valid) begin
        slot_s0  <= dmp_slot;
        apply_s0 <= dmp_apply;
      end
    end
  end

  // token payload is not reset, it is only used with valid_s0
  always @(posedge clk) begin
    if (dmp_valid) begin
      token_s0 <= {dmp_clock, dmp_tlock, dmp_mod, dmp_hard, dmp_llr};
    end
  end

  // per-carrier fifo state read in parallel or by the arbiter's grant
  wire [COUNT_W*NUM_CARRIERS-1:0] count_flat;
  wire [FIFO_AW*NUM_CARRIERS-1:0] read_pointer_flat;
  wire [NUM_CARRIERS-1:0]         fifo_request;
  wire [NUM_CARRIERS-1:0]         grant;
  wire [SLOT_W-1:0]               grant_index;

  // write word of each carrier, read as the symbol arrives and written back at the fifo write
  localparam WORD_W = 1 + SEQ_WIDTH + FIFO_AW;

  reg  [NUM_CARRIERS-1:0]    word_valid_q;
  wire [WORD_W-1:0]          word_stored_s0;
  wire [WORD_W-1:0]          word_s0;
  wire [WORD_W-1:0]          word_next_s0;
  wire                       drop_flag_s0;
  wire [SEQ_WIDTH-1:0]       sequence_s0;
  wire [FIFO_AW-1:0]         write_pointer_s0;

  pzl_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_CARRIERS)
  ) u_write_word (
      .clk    (clk),
      .rd_en  (dmp_valid),
      .rd_addr(dmp_slot),
      .rd_data(word_stored_s0),
      .wr_en  (valid_s0),
      .wr_addr(slot_s0),
      .wr_data(word_next_s0)
  );

  // a carrier whose word was never written starts at sequence 0, pointer 0, no drop
  assign word_s0 = word_valid_q[slot_s0] ? word_stored_s0 : {WORD_W{1'b0}};
  assign {drop_flag_s0, sequence_s0, write_pointer_s0} = word_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= {NUM_CARRIERS{1'b0}};
    end else if (valid_s0) begin
      word_valid_q[slot_s0] <= 1'b1;
    end
  end

  // write stage
  wire [COUNT_W-1:0]         write_count_s0;
  wire                       full_s0;
  wire                       store_s0;
  wire                       drop_s0;
  wire [ADDR_W-1:0]          write_address_s0;
  wire [FIFO_W-1:0]          write_data_s0;

  assign write_count_s0   = count_flat[COUNT_W*slot_s0 +: COUNT_W];
  assign full_s0          = write_count_s0 == COUNT_FULL;
  assign store_s0         = valid_s0 && !full_s0;
  assign drop_s0          = valid_s0 && full_s0;
  assign write_address_s0 = {slot_s0, write_pointer_s0};
  assign write_data_s0    = {drop_flag_s0, sequence_s0, token_s0};
  assign word_next_s0     = {full_s0, sequence_s0 + 1'b1,
                             store_s0 ? write_pointer_s0 + 1'b1 : write_pointer_s0};

  always @(*) begin
    ctx_drop_valid         = drop_s0;
    ctx_drop_slot          = slot_s0;
    ctx_fifo_applied_valid = valid_s0 && apply_s0;
    ctx_fifo_applied_slot  = slot_s0;
  end

  // read issue
  reg                    inflight_s1;
  reg  [SLOT_W-1:0]      inflight_carrier_s1;
  reg  [PZL_CTX_QUEUE_DEPTH-1:0] queue_valid;
  wire                   queue_room;
  wire                   issue;
  wire [ADDR_W-1:0]      read_address;
  wire [FIFO_W-1:0]      read_data_s1;

  assign queue_room   = !queue_valid[PZL_CTX_QUEUE_DEPTH-1]
                        && !(queue_valid[PZL_CTX_QUEUE_DEPTH-2] && inflight_s1);
  assign issue        = queue_room && (|fifo_request);
  assign read_address = {grant_index, read_pointer_flat[FIFO_AW*grant_index +: FIFO_AW]};

  pzl_rr_arbiter #(
      .WIDTH(NUM_CARRIERS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fifo_request),
      .advance    (issue),
      .grant      (grant),
      .grant_index(grant_index)
  );

  pzl_ram_1r1w #(
      .WIDTH(FIFO_W),
      .DEPTH(RAM_DEPTH)
  ) u_fifo_ram (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr(read_address),
      .rd_data(read_data_s1),
      .wr_en  (store_s0),
      .wr_addr(write_address_s0),
      .wr_data(write_data_s0)
  );

  // count and read pointer updates
  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_fifo
      wire                       write_this;
      wire                       store_this;
      wire                       read_this;
      reg  [COUNT_W-1:0] count_q;
      reg  [FIFO_AW-1:0] read_pointer_q;

      assign write_this = valid_s0 && (slot_s0 == c);
      assign store_this = write_this && !full_s0;
      assign read_this  = issue && grant[c];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q        <= {COUNT_W{1'b0}};
          read_pointer_q <= {FIFO_AW{1'b0}};
        end else begin
          if (store_this && !read_this) begin
            count_q <= count_q + 1'b1;
          end else if (read_this && !store_this) begin
            count_q <= count_q - 1'b1;
          end
          if (read_this) begin
            read_pointer_q <= read_pointer_q + 1'b1;
          end
        end
      end

      assign fifo_request[c] = count_q != {COUNT_W{1'b0}};

      assign count_flat[COUNT_W*c +: COUNT_W] = count_q;
      assign read_pointer_flat[FIFO_AW*c +: FIFO_AW] = read_pointer_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_s1         <= 1'b0;
      inflight_carrier_s1 <= {SLOT_W{1'b0}};
    end else begin
      inflight_s1 <= issue;
      if (issue) begin
        inflight_carrier_s1 <= grant_index;
      end
    end
  end

  // output queue, entry 0 drives m_axis
  localparam DEPTH = PZL_CTX_QUEUE_DEPTH;
  localparam ENTRY_W = PZL_BEAT_CARRIER_W + FIFO_W;

  wire [ENTRY_W-1:0]       arriving_entry;
  wire                     pop;
  wire [ENTRY_W*DEPTH-1:0] queue_data;
  wire [DEPTH-1:0]         shifted_valid;
  wire [DEPTH-1:0]         place;
  wire [ENTRY_W-1:0]       head_entry;
  wire [SEQ_WIDTH-1:0]     head_seq;
  wire [PZL_SEQ_W-1:0]     beat_seq;

  assign arriving_entry = {{(PZL_BEAT_CARRIER_W-SLOT_W){1'b0}}, inflight_carrier_s1, read_data_s1};
  assign pop            = queue_valid[0] && m_axis_tready;
  assign shifted_valid  = pop ? {1'b0, queue_valid[DEPTH-1:1]} : queue_valid;

  // an arriving entry takes the first free place after the shift
  assign place = {DEPTH{inflight_s1}} & ~shifted_valid & {shifted_valid[DEPTH-2:0], 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= {DEPTH{1'b0}};
    end else begin
      queue_valid <= shifted_valid | place;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_queue
      wire [ENTRY_W-1:0] shifted_data;
      reg  [ENTRY_W-1:0] data_q;

      if (entry == DEPTH - 1) begin : g_last
        assign shifted_data = data_q;
      end else begin : g_inner
        assign shifted_data = pop ? queue_data[ENTRY_W*(entry+1) +: ENTRY_W] : data_q;
      end

      // queue data is qualified by queue_valid and needs no reset
      always @(posedge clk) begin
        if (place[entry]) begin
          data_q <= arriving_entry;
        end else begin
          data_q <= shifted_data;
        end
      end

      assign queue_data[ENTRY_W*entry +: ENTRY_W] = data_q;
    end
  endgenerate

  assign head_entry = queue_data[ENTRY_W-1:0];
  assign head_seq   = head_entry[PZL_CTX_TOKEN_W +: SEQ_WIDTH];

  // a narrower sequence number is zero-extended into the beat's SEQ field
  generate
    if (SEQ_WIDTH < PZL_SEQ_W) begin : g_seq_extend
      assign beat_seq = {{(PZL_SEQ_W-SEQ_WIDTH){1'b0}}, head_seq};
    end else begin : g_seq_full
      assign beat_seq = head_seq;
    end
  endgenerate

  assign m_axis_tvalid = queue_valid[0];
  assign m_axis_tdata  = {{(PZL_BEAT_W-PZL_BEAT_CARRIER_LSB-PZL_BEAT_CARRIER_W){1'b0}},
                          head_entry[ENTRY_W-1:FIFO_W],
                          {(PZL_BEAT_CARRIER_LSB-PZL_BEAT_DROP_BIT-1){1'b0}},
                          head_entry[FIFO_W-1],
                          beat_seq,
                          head_entry[PZL_CTX_TOKEN_W-1:0]};

endmodule
