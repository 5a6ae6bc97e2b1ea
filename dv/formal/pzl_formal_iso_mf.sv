module pzl_formal_iso_mf (
    input wire [  1:0] token_valid,
    input wire [  5:0] token_slot,
    input wire [  1:0] token_first,
    input wire [  1:0] token_apply,
    input wire [ 15:0] token_count,
    input wire [ 47:0] token_data,
    input wire [511:0] shadow_cfg,
    input wire [ 15:0] direct_apply,
    input wire         coef_write,
    input wire [  2:0] coef_set,
    input wire [  4:0] coef_index,
    input wire [ 15:0] coef_data,
    input wire [  2:0] coef_read_set,
    input wire [  4:0] coef_read_index,
    input wire [  2:0] carrier_in
);

  `include "pzl_defs.vh"
  `include "pzl_mf_defs.vh"

  localparam NUM_CARRIERS = 8;
  localparam SLOT_W = 3;
  localparam COPIES = 2;
  localparam LATENCY = 12;
  localparam WINDOW_AGE = 10;
  localparam COEF_AGE = 9;
  localparam NUM_COLUMNS = 21;

  wire clk;

  pzl_formal_clock u_clock (.clk(clk));

  reg  rst_n = 1'b0;
  wire checking = rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  // carrier a, chosen once
  reg              started = 1'b0;
  reg [SLOT_W-1:0] carrier_q;
  wire [SLOT_W-1:0] carrier = started ? carrier_q : carrier_in;

  always @(posedge clk) begin
    started   <= 1'b1;
    carrier_q <= carrier;
  end

  // inputs registered so that they change at clock edges only
  reg [       COPIES-1:0] ing_valid;
  reg [SLOT_W*COPIES-1:0] ing_slot;
  reg [       COPIES-1:0] ing_first;
  reg [       COPIES-1:0] ing_apply;
  reg [             15:0] ing_scnt;
  reg [             47:0] ing_data;
  reg [            511:0] ctx_shadow_cfg;
  reg [             15:0] ctx_direct_apply;
  reg                     ctx_coef_wr_valid;
  reg [              2:0] ctx_coef_wr_set;
  reg [              4:0] ctx_coef_wr_index;
  reg [             15:0] ctx_coef_wr_data;
  reg [              2:0] ctx_coef_rd_set;
  reg [              4:0] ctx_coef_rd_index;

  always @(posedge clk) begin
    ing_valid         <= token_valid;
    ing_slot          <= token_slot;
    ing_first         <= token_first;
    ing_apply         <= token_apply;
    ing_scnt          <= token_count;
    ing_data          <= token_data;
    ctx_shadow_cfg    <= shadow_cfg;
    ctx_direct_apply  <= direct_apply;
    ctx_coef_wr_valid <= coef_write;
    ctx_coef_wr_set   <= coef_set;
    ctx_coef_wr_index <= coef_index;
    ctx_coef_wr_data  <= coef_data;
    ctx_coef_rd_set   <= coef_read_set;
    ctx_coef_rd_index <= coef_read_index;
  end

  // outputs per copy
  wire [COPIES-1:0] pre_valid;
  wire [SLOT_W-1:0] pre_slot    [COPIES];
  wire [COPIES-1:0] mf_valid;
  wire [SLOT_W-1:0] mf_slot     [COPIES];
  wire [COPIES-1:0] mf_first;
  wire [       7:0] mf_scnt     [COPIES];
  wire [      31:0] mf_data     [COPIES];
  wire [COPIES-1:0] applied;
  wire [SLOT_W-1:0] applied_slot[COPIES];
  wire [      23:0] active_set  [COPIES];
  wire [      15:0] coef_rd_data[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    pzl_mf #(
        .NUM_CARRIERS(NUM_CARRIERS)
    ) u_mf (
        .clk              (clk),
        .rst_n            (rst_n),
        .ing_valid        (ing_valid[k]),
        .ing_slot         (ing_slot[SLOT_W*k+:SLOT_W]),
        .ing_first        (ing_first[k]),
        .ing_apply        (ing_apply[k]),
        .ing_scnt         (ing_scnt[8*k+:8]),
        .ing_i            (ing_data[24*k+:12]),
        .ing_q            (ing_data[24*k+12+:12]),
        .ctx_shadow_cfg   (ctx_shadow_cfg[256*k+:256]),
        .ctx_direct_apply (ctx_direct_apply[8*k+:8]),
        .ctx_coef_wr_valid(ctx_coef_wr_valid),
        .ctx_coef_wr_set  (ctx_coef_wr_set),
        .ctx_coef_wr_index(ctx_coef_wr_index),
        .ctx_coef_wr_data (ctx_coef_wr_data),
        .ctx_coef_rd_set  (ctx_coef_rd_set),
        .ctx_coef_rd_index(ctx_coef_rd_index),
        .mf_coef_rd_data  (coef_rd_data[k]),
        .mf_pre_valid     (pre_valid[k]),
        .mf_pre_slot      (pre_slot[k]),
        .mf_valid         (mf_valid[k]),
        .mf_slot          (mf_slot[k]),
        .mf_first         (mf_first[k]),
        .mf_scnt          (mf_scnt[k]),
        .mf_i             (mf_data[k][15:0]),
        .mf_q             (mf_data[k][31:16]),
        .mf_applied_valid (applied[k]),
        .mf_applied_slot  (applied_slot[k]),
        .mf_active_set    (active_set[k])
    );
  end

  // carrier a's tokens and configuration equal in both copies
  wire token_shared[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_input
    assign token_shared[k] = ing_valid[k] && ing_slot[SLOT_W*k+:SLOT_W] == carrier;
  end

  always @* begin
    assume (token_shared[0] == token_shared[1]);
    if (token_shared[0]) begin
      assume (ing_first[0] == ing_first[1] && ing_apply[0] == ing_apply[1]
              && ing_scnt[7:0] == ing_scnt[15:8] && ing_data[23:0] == ing_data[47:24]);
    end
    assume (ctx_shadow_cfg[32*carrier+:32] == ctx_shadow_cfg[256+32*carrier+:32]);
    assume (ctx_direct_apply[carrier] == ctx_direct_apply[8+carrier]);
  end

  // token spacing of every carrier, proved at the ingress output by pzl_formal_ing_token_spacing
  localparam HISTORY = NUM_CARRIERS - 1;

  for (genvar k = 0; k < COPIES; k++) begin : g_spacing
    reg [HISTORY-1:0] last_valid;
    reg [SLOT_W*HISTORY-1:0] last_slot;

    always @(posedge clk) begin
      last_valid <= rst_n ? {last_valid[HISTORY-2:0], ing_valid[k]} : '0;
      last_slot <= {last_slot[SLOT_W*(HISTORY-1)-1:0], ing_slot[SLOT_W*k+:SLOT_W]};
    end

    always @* begin
      for (int j = 0; j < HISTORY; j++) begin
        if (ing_valid[k] && last_valid[j]) assume (ing_slot[SLOT_W*k+:SLOT_W] != last_slot[SLOT_W*j+:SLOT_W]);
      end
    end
  end

  // history storage has no reset, carrier a's row starts alike in both copies
  wire [PZL_MF_HIST_W*2-1:0] history_row[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_row
    for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
      localparam TOP = column == NUM_COLUMNS - 1 ? PZL_MF_HIST_W * 2 - 46 * column : 46;

      assign history_row[k][46*column+:TOP] =
          g_copy[k].u_mf.u_history.g_macro.g_bank[0].g_column[column].g_tile_32x46.u_tile.mem[carrier][TOP-1:0];
    end
  end

  always @* begin
    if (!rst_n) assume (history_row[0] == history_row[1]);
  end

  // the two filter rails are cut, equal outputs for equal window and coefficients
  wire [COPIES-1:0] rail_valid;
  wire [PZL_MF_WINDOW_W-1:0] window_i[COPIES];
  wire [PZL_MF_WINDOW_W-1:0] window_q[COPIES];
  wire [PZL_MF_SET_BITS-1:0] coef[COPIES];
  wire [PZL_DATA_W-1:0] filtered_i[COPIES];
  wire [PZL_DATA_W-1:0] filtered_q[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_cut
    assign rail_valid[k] = g_copy[k].u_mf.mf_valid_q[LATENCY];
    assign window_i[k] = g_copy[k].u_mf.u_rail_i.mf_window_s2;
    assign window_q[k] = g_copy[k].u_mf.u_rail_q.mf_window_s2;
    assign coef[k] = g_copy[k].u_mf.mf_coef_s3;
    assign filtered_i[k] = g_copy[k].u_mf.u_rail_i.mf_filtered_q;
    assign filtered_q[k] = g_copy[k].u_mf.u_rail_q.mf_filtered_q;
  end

  reg [WINDOW_AGE:1] window_i_equal;
  reg [WINDOW_AGE:1] window_q_equal;
  reg [  COEF_AGE:1] coef_equal;

  always @(posedge clk) begin
    window_i_equal <= {window_i_equal[WINDOW_AGE-1:1], window_i[0] == window_i[1]};
    window_q_equal <= {window_q_equal[WINDOW_AGE-1:1], window_q[0] == window_q[1]};
    coef_equal     <= {coef_equal[COEF_AGE-1:1], coef[0] == coef[1]};
  end

  always @* begin
    if (rail_valid == 2'b11 && coef_equal[COEF_AGE]) begin
      if (window_i_equal[WINDOW_AGE]) assume (filtered_i[0] == filtered_i[1]);
      if (window_q_equal[WINDOW_AGE]) assume (filtered_q[0] == filtered_q[1]);
    end
  end

  // carrier a's outputs
  wire out_shared[COPIES];
  wire pre_shared[COPIES];
  wire applied_shared[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_shared
    assign out_shared[k] = mf_valid[k] && mf_slot[k] == carrier;
    assign pre_shared[k] = pre_valid[k] && pre_slot[k] == carrier;
    assign applied_shared[k] = applied[k] && applied_slot[k] == carrier;
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_mf_token: assert (out_shared[0] == out_shared[1] && pre_shared[0] == pre_shared[1]
          && (!out_shared[0] || (mf_first[0] == mf_first[1] && mf_scnt[0] == mf_scnt[1]
                                 && mf_data[0] == mf_data[1])));
      pzl_formal_iso_mf_report: assert (applied_shared[0] == applied_shared[1]
          && active_set[0][3*carrier+:3] == active_set[1][3*carrier+:3] && coef_rd_data[0] == coef_rd_data[1]);
    end
  end

`ifndef SPEC_ONLY
  // carrier a's tokens in every stage, its row, the table and the delay lines
  wire [LATENCY:1] at_stage[COPIES];

  for (genvar k = 0; k < COPIES; k++) begin : g_stage
    for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_at
      assign at_stage[k][stage] = g_copy[k].u_mf.mf_valid_q[stage]
                                  && g_copy[k].u_mf.mf_slot_q[SLOT_W*(stage-1)+:SLOT_W] == carrier;
    end
  end

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_check
    always @* begin
      if (checking && at_stage[0][stage]) begin
        pzl_formal_iso_mf_stage_state: assert (
            g_copy[0].u_mf.mf_first_q[stage] == g_copy[1].u_mf.mf_first_q[stage]
            && g_copy[0].u_mf.mf_scnt_q[8*(stage-1)+:8] == g_copy[1].u_mf.mf_scnt_q[8*(stage-1)+:8]
            && (stage < 3 || (window_i_equal[stage-2] && window_q_equal[stage-2]))
            && (stage < 4 || coef_equal[stage-3]));
      end
    end
  end

  for (genvar k = 0; k < COPIES; k++) begin : g_copy_state
    always @* begin
      if (checking) begin
        pzl_formal_iso_mf_copy_state: assert (
            g_copy[k].u_mf.u_rail_i.mf_valid_q == g_copy[k].u_mf.mf_valid_q[LATENCY-1:1]
            && g_copy[k].u_mf.u_rail_q.mf_valid_q == g_copy[k].u_mf.mf_valid_q[LATENCY-1:1]
            && g_spacing[k].last_valid == g_copy[k].u_mf.mf_valid_q[HISTORY:1]);
      end
    end

    for (genvar j = 0; j < HISTORY; j++) begin : g_input
      always @* begin
        if (checking && g_spacing[k].last_valid[j]) begin
          pzl_formal_iso_mf_input_state: assert (g_spacing[k].last_slot[SLOT_W*j+:SLOT_W]
                                                 == g_copy[k].u_mf.mf_slot_q[SLOT_W*j+:SLOT_W]);
        end
      end
    end
  end

  always @* begin
    if (checking) begin
      pzl_formal_iso_mf_pipe_state: assert (at_stage[0] == at_stage[1]);
      pzl_formal_iso_mf_row_state: assert (history_row[0] == history_row[1]
          && g_copy[0].u_mf.mf_coef_table == g_copy[1].u_mf.mf_coef_table
          && g_copy[0].u_mf.mf_active_set_q[3*carrier+:3] == g_copy[1].u_mf.mf_active_set_q[3*carrier+:3]);
      if (at_stage[0][1]) begin
        pzl_formal_iso_mf_s1_state: assert (
            g_copy[0].u_mf.mf_apply_s1 == g_copy[1].u_mf.mf_apply_s1
            && g_copy[0].u_mf.mf_set_s1 == g_copy[1].u_mf.mf_set_s1
            && g_copy[0].u_mf.mf_history_i_s1 == g_copy[1].u_mf.mf_history_i_s1
            && g_copy[0].u_mf.mf_history_q_s1 == g_copy[1].u_mf.mf_history_q_s1
            && g_copy[0].u_mf.u_rail_i.mf_first_s1 == g_copy[1].u_mf.u_rail_i.mf_first_s1
            && g_copy[0].u_mf.u_rail_q.mf_first_s1 == g_copy[1].u_mf.u_rail_q.mf_first_s1
            && g_copy[0].u_mf.u_rail_i.mf_sample_s1 == g_copy[1].u_mf.u_rail_i.mf_sample_s1
            && g_copy[0].u_mf.u_rail_q.mf_sample_s1 == g_copy[1].u_mf.u_rail_q.mf_sample_s1);
      end
      if (at_stage[0][2]) begin
        pzl_formal_iso_mf_s2_state: assert (g_copy[0].u_mf.mf_set_s2 == g_copy[1].u_mf.mf_set_s2
            && window_i[0] == window_i[1] && window_q[0] == window_q[1]);
      end
      if (at_stage[0][3]) begin
        pzl_formal_iso_mf_s3_state: assert (coef[0] == coef[1]);
      end
    end
  end
`endif

`ifdef COVER
  // a later token of a that is not its first, after the copies differed on another carrier
  reg differed = 1'b0;

  always @(posedge clk) begin
    if (checking && mf_valid[0] && !mf_valid[1] && mf_slot[0] != carrier) differed <= 1'b1;
  end

  always @* begin
    if (checking) begin
      pzl_formal_cover_iso_mf_token: cover (differed && out_shared[0] && !mf_first[0]);
    end
  end
`endif

endmodule
