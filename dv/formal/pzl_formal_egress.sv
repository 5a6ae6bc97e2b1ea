module pzl_formal_egress #(
    parameter NUM_CARRIERS = 8,
    parameter FIFO_DEPTH   = 2,
    parameter SEQ_WIDTH    = 3
) (
    input wire                            sink_ready,
    input wire                            token_valid,
    input wire [$clog2(NUM_CARRIERS)-1:0] token_slot,
    input wire                            token_apply,
    input wire [                    31:0] token_data,
    input wire                            track_carrier_in,
    input wire                            track_pick,
    input wire                            backpressure_in
);

  `include "pzl_defs.vh"
  `include "pzl_ctx_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam LIVE = 2;
  localparam DEPTH = PZL_CTX_QUEUE_DEPTH;
  localparam FIFO_AW = $clog2(FIFO_DEPTH);
  localparam COUNT_W = FIFO_AW + 1;
  localparam FIFO_W = 1 + SEQ_WIDTH + PZL_CTX_TOKEN_W;
  localparam ENTRY_W = PZL_BEAT_CARRIER_W + FIFO_W;
  localparam WORD_W = 1 + SEQ_WIDTH + FIFO_AW;
  localparam SEQ_LSB = PZL_CTX_TOKEN_W;
  localparam [COUNT_W-1:0] COUNT_FULL = FIFO_DEPTH;
  localparam [SEQ_WIDTH-1:0] SEQ_LAST = {SEQ_WIDTH{1'b1}};

  // stored symbols of one carrier not yet delivered, at most FIFO_DEPTH + DEPTH
  localparam HELD_AW = $clog2(FIFO_DEPTH + DEPTH + 1);
  localparam HELD_SLOTS = 1 << HELD_AW;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  // reset in the first cycle only
  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // chosen once
  reg  started = 1'b0;
  reg  track_carrier_q;
  reg  backpressure_q;
  wire track_carrier = started ? track_carrier_q : track_carrier_in;
  wire backpressure = started ? backpressure_q : backpressure_in;

  always @(posedge clk) begin
    started         <= 1'b1;
    track_carrier_q <= track_carrier;
    backpressure_q  <= backpressure;
  end

  // unit inputs, registered so that they change at clock edges only
  reg              m_axis_tready;
  reg              dmp_valid;
  reg [SLOT_W-1:0] dmp_slot;
  reg              dmp_apply;
  reg [      31:0] dmp_data;
  reg              dmp_pick;

  always @(posedge clk) begin
    m_axis_tready <= sink_ready || !backpressure;
    dmp_valid     <= token_valid;
    dmp_slot      <= token_slot;
    dmp_apply     <= token_apply;
    dmp_data      <= token_data;
    dmp_pick      <= track_pick;
  end

  wire              m_axis_tvalid;
  wire [      63:0] m_axis_tdata;
  wire              drop_valid;
  wire [SLOT_W-1:0] drop_slot;

  pzl_ctx_egress #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .FIFO_DEPTH  (FIFO_DEPTH),
      .SEQ_WIDTH   (SEQ_WIDTH)
  ) u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dmp_valid             (dmp_valid),
      .dmp_slot              (dmp_slot),
      .dmp_apply             (dmp_apply),
      .dmp_llr               (dmp_data[23:0]),
      .dmp_hard              (dmp_data[27:24]),
      .dmp_mod               (dmp_data[29:28]),
      .dmp_tlock             (dmp_data[30]),
      .dmp_clock             (dmp_data[31]),
      .ctx_drop_valid        (drop_valid),
      .ctx_drop_slot         (drop_slot),
      .ctx_fifo_applied_valid(),
      .ctx_fifo_applied_slot (),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata)
  );

  // beat fields
  wire [   SLOT_W-1:0] beat_carrier = m_axis_tdata[PZL_BEAT_CARRIER_LSB+:SLOT_W];
  wire [SEQ_WIDTH-1:0] beat_seq = m_axis_tdata[PZL_BEAT_SEQ_LSB+:SEQ_WIDTH];
  wire [    PZL_SEQ_W-1:0] beat_seq_field = m_axis_tdata[PZL_BEAT_SEQ_LSB+:PZL_SEQ_W];
  wire                 beat_drop = m_axis_tdata[PZL_BEAT_DROP_BIT];
  wire                 beat = m_axis_tvalid && m_axis_tready;

  // fifo ports
  wire              store = u_egress.u_fifo_ram.wr_en;
  wire [SLOT_W-1:0] store_carrier = u_egress.u_fifo_ram.wr_addr[FIFO_AW+:SLOT_W];
  wire [FIFO_AW-1:0] store_row = u_egress.u_fifo_ram.wr_addr[FIFO_AW-1:0];
  wire [ FIFO_W-1:0] store_data = u_egress.u_fifo_ram.wr_data;
  wire [SEQ_WIDTH-1:0] store_seq = store_data[SEQ_LSB+:SEQ_WIDTH];
  wire              store_drop = store_data[FIFO_W-1];
  wire              fetch = u_egress.u_fifo_ram.rd_en;
  wire [SLOT_W-1:0] fetch_carrier = u_egress.u_fifo_ram.rd_addr[FIFO_AW+:SLOT_W];
  wire [FIFO_AW-1:0] fetch_row = u_egress.u_fifo_ram.rd_addr[FIFO_AW-1:0];

  // the previous symbol token, now at the fifo write
  reg              last_valid = 1'b0;
  reg [SLOT_W-1:0] last_slot;
  reg              last_tracked = 1'b0;

  // per-carrier model
  reg  [           SEQ_WIDTH-1:0] written       [LIVE];
  reg  [             COUNT_W-1:0] stores        [LIVE];
  reg  [             COUNT_W-1:0] fetches       [LIVE];
  reg                             dropped       [LIVE];
  reg  [           SEQ_WIDTH-1:0] next_out      [LIVE];
  reg                             wrapped       [LIVE];
  reg  [HELD_SLOTS*SEQ_WIDTH-1:0] held_seq      [LIVE];
  reg  [          HELD_SLOTS-1:0] held_drop     [LIVE];
  reg  [          HELD_SLOTS-1:0] held_tracked  [LIVE];
  reg  [             HELD_AW-1:0] held_in       [LIVE];
  reg  [             HELD_AW-1:0] held_out      [LIVE];
  reg                             tracked_seen = 1'b0;
  reg  [                    31:0] tracked_data;

  initial begin
    for (int c = 0; c < LIVE; c++) begin
      written[c]  = '0;
      stores[c]   = '0;
      fetches[c]  = '0;
      dropped[c]  = 1'b0;
      next_out[c] = '0;
      wrapped[c]  = 1'b0;
      held_in[c]  = '0;
      held_out[c] = '0;
    end
  end

  for (genvar c = 0; c < LIVE; c++) begin : g_model
    wire token = dmp_valid && dmp_slot == SLOT_W'(c);
    wire drop_here = drop_valid && drop_slot == SLOT_W'(c);
    wire staged = last_valid && last_slot == SLOT_W'(c);
    wire kept = staged && !drop_here;

    always @(posedge clk) begin
      if (checking) begin
        if (token) written[c] <= written[c] + 1'b1;
        if (token && written[c] == SEQ_LAST) wrapped[c] <= 1'b1;
        if (store && store_carrier == SLOT_W'(c)) stores[c] <= stores[c] + 1'b1;
        if (fetch && fetch_carrier == SLOT_W'(c)) fetches[c] <= fetches[c] + 1'b1;

        // a symbol at the fifo write is kept unless its drop is reported
        if (drop_here) dropped[c] <= 1'b1;
        else if (kept) dropped[c] <= 1'b0;
        if (kept) begin
          held_seq[c][SEQ_WIDTH*held_in[c]+:SEQ_WIDTH] <= written[c] - 1'b1;
          held_drop[c][held_in[c]]    <= dropped[c];
          held_tracked[c][held_in[c]] <= last_tracked;
          held_in[c]                  <= held_in[c] + 1'b1;
        end

        if (beat && beat_carrier == SLOT_W'(c)) begin
          held_out[c] <= held_out[c] + 1'b1;
          next_out[c] <= beat_seq + 1'b1;
        end
      end
    end
  end

  // tracked symbol, picked by a free input at any token of the tracked carrier
  wire track_token = dmp_valid && dmp_slot == SLOT_W'(track_carrier) && dmp_pick && !tracked_seen;

  always @(posedge clk) begin
    last_valid   <= dmp_valid && rst_n;
    last_slot    <= dmp_slot;
    last_tracked <= checking && track_token;
    if (checking && track_token) begin
      tracked_seen <= 1'b1;
      tracked_data <= dmp_data;
    end
  end

  // environment
  always @* begin
    // the write word is read as a symbol arrives and written back one cycle later
    if (dmp_valid && last_valid) assume (dmp_slot != last_slot);
    if (dmp_valid) assume (dmp_slot < LIVE);
`ifdef COVER
    // the covers need no payload, which shortens the search
    assume (token_data == '0 && !token_apply);
`endif
`ifdef COVER_WRAP
    // One carrier at its highest rate and a sink that stays ready once it is, so that the
    // solver reaches the run of 8 drops at cycle 30 within the time-out.
    assume (token_data == '0 && !token_apply && token_slot == '0 && !track_pick && backpressure_in);
    assume (token_valid == !dmp_valid && (sink_ready || !m_axis_tready));
`endif
  end

  // properties, named as their concurrent forms in pzl_formal_props
  wire [  HELD_AW-1:0] beat_head = held_out[beat_carrier[0]];
  wire                 beat_held = held_in[beat_carrier[0]] != beat_head;
  wire [SEQ_WIDTH-1:0] beat_expected = held_seq[beat_carrier[0]][SEQ_WIDTH*beat_head+:SEQ_WIDTH];
  wire                 beat_dropped = held_drop[beat_carrier[0]][beat_head];
  wire                 tracked_beat = beat && beat_carrier < LIVE && held_tracked[beat_carrier[0]][beat_head];
  wire [SEQ_WIDTH-1:0] store_written = written[store_carrier[0]];
  wire                 store_dropped = dropped[store_carrier[0]];
  wire [  COUNT_W-1:0] store_stores = stores[store_carrier[0]];
  wire [  COUNT_W-1:0] store_fetches = fetches[store_carrier[0]];
  wire [  COUNT_W-1:0] fetch_stores = stores[fetch_carrier[0]];
  wire [  COUNT_W-1:0] fetch_fetches = fetches[fetch_carrier[0]];

`ifdef CHECK_FIFO
  always @* begin
    if (checking && beat) pzl_formal_sequence: assert (beat_held && beat_seq == beat_expected);
  end

  always @* begin
    if (checking && m_axis_tvalid) begin
      pzl_formal_fifo_read: assert (beat_carrier < LIVE && beat_seq_field == PZL_SEQ_W'(beat_seq)
                                    && beat_held && beat_seq == beat_expected);
    end
  end

  always @* begin
    if (checking && beat) pzl_formal_drop_flag: assert (beat_drop == beat_dropped);
  end

  for (genvar c = 0; c < LIVE; c++) begin : g_held
    always @* begin
      if (checking) pzl_formal_held: assert (HELD_AW'(held_in[c] - held_out[c]) <= HELD_AW'(FIFO_DEPTH + DEPTH));
    end
  end

  always @* begin
    if (checking && (last_valid || drop_valid || store)) begin
      pzl_formal_drop_events: assert (last_valid && drop_valid != store
                                      && (drop_valid ? drop_slot : store_carrier) == last_slot);
    end
  end

  always @* begin
    if (checking && store) begin
      pzl_formal_egress_numbering: assert (store_carrier < LIVE && store_seq == store_written - 1'b1);
      pzl_formal_egress_drop_mark: assert (store_drop == store_dropped);
      pzl_formal_egress_no_overwrite: assert (store_stores - store_fetches < COUNT_FULL
                                              && store_row == store_stores[FIFO_AW-1:0]);
    end
  end

  always @* begin
    if (checking && fetch) begin
      pzl_formal_egress_no_overread: assert (fetch_carrier < LIVE && fetch_fetches != fetch_stores
                                             && fetch_row == fetch_fetches[FIFO_AW-1:0]);
    end
  end
`endif

`ifdef CHECK_NO_DROP
  always @* begin
    if (checking && !backpressure && m_axis_tvalid) pzl_formal_no_drop: assert (!beat_drop);
  end
`endif

`ifdef CHECK_CONTENT
  always @* begin
    if (checking && tracked_beat) pzl_formal_content: assert (tracked_seen && m_axis_tdata[31:0] == tracked_data);
  end
`endif

  // unit state named by the invariants
  wire [ NUM_CARRIERS-1:0] word_valid = u_egress.word_valid_q;
  wire [       WORD_W-1:0] word_read = u_egress.u_write_word.g_flops.rd_data_q;
  wire                     valid_s0 = u_egress.valid_s0;
  wire [       SLOT_W-1:0] slot_s0 = u_egress.slot_s0;
  wire [             31:0] token_s0 = u_egress.token_s0;
  wire                     inflight = u_egress.inflight_s1;
  wire [       SLOT_W-1:0] inflight_carrier = u_egress.inflight_carrier_s1;
  wire [       FIFO_W-1:0] inflight_entry = u_egress.read_data_s1;
  wire [        DEPTH-1:0] queue_valid = u_egress.queue_valid;
  wire [ENTRY_W*DEPTH-1:0] queue_data = u_egress.queue_data;

  wire [WORD_W-1:0] word_row[NUM_CARRIERS];
  wire [COUNT_W-1:0] count[NUM_CARRIERS];
  wire [FIFO_AW-1:0] read_pointer[NUM_CARRIERS];

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_unit
    assign word_row[c] = u_egress.u_write_word.g_flops.g_row[c].row_q;
    assign count[c] = u_egress.g_fifo[c].count_q;
    assign read_pointer[c] = u_egress.g_fifo[c].read_pointer_q;
  end

  // every stored symbol of a carrier in delivery order (output queue, the read in flight, the fifo),
  // each against the model's symbol at the same place
  for (genvar c = 0; c < LIVE; c++) begin : g_chain
    wire [   WORD_W-1:0] word = word_valid[c] ? word_row[c] : {WORD_W{1'b0}};
    wire                 word_drop = word[WORD_W-1];
    wire [SEQ_WIDTH-1:0] word_seq = word[FIFO_AW+:SEQ_WIDTH];
    wire [  FIFO_AW-1:0] word_pointer = word[FIFO_AW-1:0];
    wire                 in_s0 = valid_s0 && slot_s0 == SLOT_W'(c);

    reg [HELD_AW-1:0] front_held;
    reg [HELD_AW-1:0] place;
    reg               front_ok;
    reg               front_content_ok;
    reg               front_dropped;
    reg [ FIFO_W-1:0] entry;
    reg               present;

    // the queue entries and the read in flight, in order
    always @* begin
      front_held       = '0;
      front_ok         = 1'b1;
      front_content_ok = 1'b1;
      front_dropped    = 1'b0;
      for (int position = 0; position <= DEPTH; position++) begin
        if (position < DEPTH) begin
          present = queue_valid[position]
                    && queue_data[ENTRY_W*position+FIFO_W+:SLOT_W] == SLOT_W'(c);
          entry   = queue_data[ENTRY_W*position+:FIFO_W];
        end else begin
          present = inflight && inflight_carrier == SLOT_W'(c);
          entry   = inflight_entry;
        end
        place = held_out[c] + front_held;
        if (present) begin
          front_held    = front_held + 1'b1;
          front_dropped = front_dropped || held_drop[c][place];
          if (entry[SEQ_LSB+:SEQ_WIDTH] != held_seq[c][SEQ_WIDTH*place+:SEQ_WIDTH]
              || entry[FIFO_W-1] != held_drop[c][place]) begin
            front_ok = 1'b0;
          end
          if (held_tracked[c][place] && !(tracked_seen && entry[31:0] == tracked_data)) begin
            front_content_ok = 1'b0;
          end
        end
      end
    end

    // the fifo rows from the read pointer
    wire [FIFO_W-1:0] row[FIFO_DEPTH];
    wire [FIFO_DEPTH-1:0] row_bad;
    wire [FIFO_DEPTH-1:0] row_content_bad;
    wire [FIFO_DEPTH-1:0] row_dropped;

    for (genvar r = 0; r < FIFO_DEPTH; r++) begin : g_row
      localparam [FIFO_AW-1:0] ROW = r;

      wire [FIFO_AW-1:0] offset = ROW - read_pointer[c];
      wire               here = {1'b0, offset} < count[c];
      wire [HELD_AW-1:0] row_place = held_out[c] + front_held + HELD_AW'(offset);

      assign row[r] = u_egress.u_fifo_ram.g_flops.g_row[c*FIFO_DEPTH+r].row_q;
      assign row_bad[r] = here && (row[r][SEQ_LSB+:SEQ_WIDTH] != held_seq[c][SEQ_WIDTH*row_place+:SEQ_WIDTH]
                                   || row[r][FIFO_W-1] != held_drop[c][row_place]);
      assign row_content_bad[r] = here && held_tracked[c][row_place]
                                  && !(tracked_seen && row[r][31:0] == tracked_data);
      assign row_dropped[r] = here && held_drop[c][row_place];
    end

    wire [HELD_AW-1:0] held = held_in[c] - held_out[c];
    wire               content_ok = front_content_ok && row_content_bad == '0;

`ifndef SPEC_ONLY
    always @* begin
      if (checking) begin
        pzl_formal_egress_front_state: assert (front_ok);
        pzl_formal_egress_row_state: assert (row_bad == '0);
        pzl_formal_egress_held_state: assert (held == front_held + HELD_AW'(count[c]));
`ifdef CHECK_CONTENT
        pzl_formal_egress_content_state: assert (content_ok);
`endif
        pzl_formal_egress_word_state: assert (word_seq == written[c] - SEQ_WIDTH'(in_s0)
                                              && word_drop == dropped[c]);
        pzl_formal_egress_count_state: assert (count[c] <= COUNT_FULL && count[c] == stores[c] - fetches[c]
                                               && word_pointer == stores[c][FIFO_AW-1:0]
                                               && read_pointer[c] == fetches[c][FIFO_AW-1:0]);
`ifdef CHECK_NO_DROP
        if (!backpressure) begin
          pzl_formal_egress_gapless_state: assert (!dropped[c] && !front_dropped && row_dropped == '0);
        end
`endif
`ifdef CHECK_CONTENT
        if (in_s0 && last_tracked) begin
          pzl_formal_egress_token_state: assert (tracked_seen && token_s0 == tracked_data);
        end
`endif
      end
    end
`endif
  end

  reg idle_ok;

  always @* begin
    idle_ok = !inflight || inflight_carrier < LIVE;
    for (int c = LIVE; c < NUM_CARRIERS; c++) begin
      if (count[c] != '0 || word_valid[c]) idle_ok = 1'b0;
    end
    for (int position = 0; position < DEPTH; position++) begin
      if (queue_valid[position] && queue_data[ENTRY_W*position+FIFO_W+:PZL_BEAT_CARRIER_W] >= LIVE) begin
        idle_ok = 1'b0;
      end
    end
  end

`ifndef SPEC_ONLY
  // the model starts with the unit's reset
  always @* begin
    pzl_formal_egress_reset_state: assert (started == rst_n && (rst_n || (!tracked_seen && !last_valid
                                           && !last_tracked && written[0] == '0 && written[1] == '0
                                           && stores[0] == '0 && stores[1] == '0 && fetches[0] == '0
                                           && fetches[1] == '0 && !dropped[0] && !dropped[1]
                                           && held_in[0] == held_out[0] && held_in[1] == held_out[1])));
  end

  always @* begin
    if (checking) begin
      pzl_formal_egress_stage_state: assert (valid_s0 == last_valid && (!last_tracked || last_valid)
                                             && (!valid_s0 || (slot_s0 == last_slot && slot_s0 < LIVE
                                                 && (!word_valid[slot_s0] || word_read == word_row[slot_s0]))));
      pzl_formal_egress_queue_state: assert ((queue_valid & (queue_valid + 1'b1)) == '0
                                             && 3'(queue_valid[0]) + 3'(queue_valid[1]) + 3'(queue_valid[2])
                                                + 3'(inflight) <= 3'(DEPTH));
      pzl_formal_egress_idle_state: assert (idle_ok);
`ifdef CHECK_NO_DROP
      if (!backpressure) begin
        pzl_formal_egress_flow_state: assert (m_axis_tready && !queue_valid[1] && count[0] + count[1] <= 1);
      end
`endif
    end
  end
`endif

`ifdef COVER
  always @* begin
    if (checking) begin
      pzl_formal_cover_egress_full: cover (count[1] == COUNT_FULL);
      pzl_formal_cover_egress_drop: cover (drop_valid && drop_slot == SLOT_W'(1));
      pzl_formal_cover_egress_drop_store: cover (store && store_drop && store_carrier == SLOT_W'(1));
      pzl_formal_cover_egress_flag: cover (beat && beat_drop && beat_carrier == SLOT_W'(1));
    end
  end
`endif

`ifdef COVER_WRAP
  always @* begin
    if (checking) begin
      pzl_formal_cover_egress_wrap: cover (beat && beat_carrier == SLOT_W'(0) && beat_seq == '0 && wrapped[0]);
      pzl_formal_cover_egress_lap: cover (beat && beat_carrier == SLOT_W'(0) && beat_drop && beat_seq == next_out[0]);
    end
  end
`endif

endmodule
