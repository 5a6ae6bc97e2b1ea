module pzl_mf (
    clk,
    rst_n,
    ing_valid,
    ing_slot,
    ing_first,
    ing_apply,
    ing_scnt,
    ing_i,
    ing_q,
    ctx_shadow_cfg,
    ctx_direct_apply,
    ctx_coef_wr_valid,
    ctx_coef_wr_set,
    ctx_coef_wr_index,
    ctx_coef_wr_data,
    ctx_coef_rd_set,
    ctx_coef_rd_index,
    mf_coef_rd_data,
    mf_pre_valid,
    mf_pre_slot,
    mf_valid,
    mf_slot,
    mf_first,
    mf_scnt,
    mf_i,
    mf_q,
    mf_applied_valid,
    mf_applied_slot,
    mf_active_set
);

  parameter NUM_CARRIERS = 32;

  `include "pzl_defs.vh"
  `include "pzl_mf_defs.vh"
  `include "pzl_mf_coef_default.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam CFG_W = 32;
  localparam LAST_STAGE = 12;
  localparam NUM_WORDS = PZL_NUM_SETS * PZL_NUM_COEF;

  input wire clk;
  input wire rst_n;

  input wire ing_valid;
  input wire [SLOT_W-1:0] ing_slot;
  input wire ing_first;
  input wire ing_apply;
  input wire [PZL_SCNT_W-1:0] ing_scnt;
  input wire [PZL_IQ_W-1:0] ing_i;
  input wire [PZL_IQ_W-1:0] ing_q;

  input wire [CFG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg;
  input wire [NUM_CARRIERS-1:0] ctx_direct_apply;

  input wire ctx_coef_wr_valid;
  input wire [PZL_SET_W-1:0] ctx_coef_wr_set;
  input wire [PZL_MF_INDEX_W-1:0] ctx_coef_wr_index;
  input wire [PZL_COEF_W-1:0] ctx_coef_wr_data;
  input wire [PZL_SET_W-1:0] ctx_coef_rd_set;
  input wire [PZL_MF_INDEX_W-1:0] ctx_coef_rd_index;
  output wire [PZL_COEF_W-1:0] mf_coef_rd_data;

  output wire mf_pre_valid;
  output wire [SLOT_W-1:0] mf_pre_slot;
  output wire mf_valid;
  output wire [SLOT_W-1:0] mf_slot;
  output wire mf_first;
  output wire [PZL_SCNT_W-1:0] mf_scnt;
  output wire [PZL_DATA_W-1:0] mf_i;
  output wire [PZL_DATA_W-1:0] mf_q;

  output wire mf_applied_valid;
  output wire [SLOT_W-1:0] mf_applied_slot;
  output wire [PZL_SET_W*NUM_CARRIERS-1:0] mf_active_set;

  genvar word;
  genvar carrier;
  genvar stage;

  // coefficient table
  wire [PZL_MF_TABLE_W-1:0] mf_coef_table;

  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_word
      localparam integer SET_NUMBER = word / PZL_NUM_COEF;
      localparam integer INDEX_NUMBER = word % PZL_NUM_COEF;
      localparam [PZL_SET_W-1:0] WORD_SET = SET_NUMBER[PZL_SET_W-1:0];
      localparam [PZL_MF_INDEX_W-1:0] WORD_INDEX = INDEX_NUMBER[PZL_MF_INDEX_W-1:0];

      wire                  write;
      wire                  word_clk;
      reg  [PZL_COEF_W-1:0] word_q;

      assign write = ctx_coef_wr_valid && (ctx_coef_wr_set == WORD_SET) &&
          (ctx_coef_wr_index == WORD_INDEX);

      // one gate per word, open while rst_n is low because a simulator resets a
      // gated flop only on an edge
      pzl_clock_gate u_word_gate (
          .clk        (clk),
          .enable     (write || !rst_n),
          .test_enable(1'b0),
          .gated_clk  (word_clk)
      );

      always @(posedge word_clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q <= PZL_MF_COEF_DEFAULT[word*PZL_COEF_W+:PZL_COEF_W];
        end else begin
          word_q <= ctx_coef_wr_data;
        end
      end

      assign mf_coef_table[word*PZL_COEF_W+:PZL_COEF_W] = word_q;
    end
  endgenerate

  // register read port
  wire [PZL_MF_SET_BITS-1:0] mf_rd_set_words;
  wire mf_rd_index_valid;

  assign mf_rd_set_words = mf_coef_table[ctx_coef_rd_set*PZL_MF_SET_BITS+:PZL_MF_SET_BITS];
  assign mf_rd_index_valid = ctx_coef_rd_index < PZL_NUM_COEF;
  assign mf_coef_rd_data = mf_rd_index_valid ?
      mf_rd_set_words[ctx_coef_rd_index*PZL_COEF_W+:PZL_COEF_W] : {PZL_COEF_W{1'b0}};

  // set select at entry
  reg [PZL_SET_W*NUM_CARRIERS-1:0] mf_active_set_q;

  wire [PZL_SET_W-1:0] mf_shadow_set_s0;
  wire [PZL_SET_W-1:0] mf_set_s0;

  assign mf_shadow_set_s0 = ctx_shadow_cfg[ing_slot*CFG_W+PZL_CFG_SET_LSB+:PZL_SET_W];
  assign mf_set_s0 = ing_apply ? mf_shadow_set_s0 :
      mf_active_set_q[ing_slot*PZL_SET_W+:PZL_SET_W];

  // control pipeline
  reg [LAST_STAGE:1] mf_valid_q;
  reg [SLOT_W*LAST_STAGE-1:0] mf_slot_q;
  reg [LAST_STAGE:1] mf_first_q;
  reg [PZL_SCNT_W*LAST_STAGE-1:0] mf_scnt_q;
  reg mf_apply_s1;
  reg [PZL_SET_W-1:0] mf_set_s1;
  reg [PZL_SET_W-1:0] mf_set_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_valid_q <= {LAST_STAGE{1'b0}};
      mf_apply_s1 <= 1'b0;
    end else begin
      mf_valid_q <= {mf_valid_q[LAST_STAGE-1:1], ing_valid};
      mf_apply_s1 <= ing_valid && ing_apply;
    end
  end

  always @(posedge clk) begin
    if (ing_valid) begin
      mf_slot_q[0+:SLOT_W] <= ing_slot;
      mf_first_q[1] <= ing_first;
      mf_scnt_q[0+:PZL_SCNT_W] <= ing_scnt;
      mf_set_s1 <= mf_set_s0;
    end
    if (mf_valid_q[1]) begin
      mf_set_s2 <= mf_set_s1;
    end
  end

  generate
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        if (mf_valid_q[stage-1]) begin
          mf_slot_q[(stage-1)*SLOT_W+:SLOT_W] <= mf_slot_q[(stage-2)*SLOT_W+:SLOT_W];
          mf_first_q[stage] <= mf_first_q[stage-1];
          mf_scnt_q[(stage-1)*PZL_SCNT_W+:PZL_SCNT_W] <=
              mf_scnt_q[(stage-2)*PZL_SCNT_W+:PZL_SCNT_W];
        end
      end
    end
  endgenerate

  // active set per carrier
  wire [SLOT_W-1:0] mf_slot_s1;

  assign mf_slot_s1 = mf_slot_q[0+:SLOT_W];
  assign mf_applied_valid = mf_apply_s1;
  assign mf_applied_slot = mf_slot_s1;
  assign mf_active_set = mf_active_set_q;

  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_carrier
      localparam [SLOT_W-1:0] CARRIER_SLOT = carrier;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mf_active_set_q[carrier*PZL_SET_W+:PZL_SET_W] <= {PZL_SET_W{1'b0}};
        end else if (ctx_direct_apply[carrier]) begin
          mf_active_set_q[carrier*PZL_SET_W+:PZL_SET_W] <=
              ctx_shadow_cfg[carrier*CFG_W+PZL_CFG_SET_LSB+:PZL_SET_W];
        end else if (mf_apply_s1 && (mf_slot_s1 == CARRIER_SLOT)) begin
          mf_active_set_q[carrier*PZL_SET_W+:PZL_SET_W] <= mf_set_s1;
        end
      end
    end
  endgenerate

  // coefficient fetch, shared by both rails
  reg [PZL_MF_SET_BITS-1:0] mf_coef_s3;

  wire mf_clk_s3;

  pzl_clock_gate u_gate_s3 (
      .clk        (clk),
      .enable     (mf_valid_q[2]),
      .test_enable(1'b0),
      .gated_clk  (mf_clk_s3)
  );

  always @(posedge mf_clk_s3) begin
    mf_coef_s3 <= mf_coef_table[mf_set_s2*PZL_MF_SET_BITS+:PZL_MF_SET_BITS];
  end

  // history of both rails, one word per carrier, read at entry and written back two stages later
  wire [PZL_MF_HIST_W-1:0] mf_history_i_s1;
  wire [PZL_MF_HIST_W-1:0] mf_history_q_s1;
  wire [PZL_MF_HIST_W-1:0] mf_history_i_s2;
  wire [PZL_MF_HIST_W-1:0] mf_history_q_s2;
  wire [SLOT_W-1:0] mf_slot_s2;

  assign mf_slot_s2 = mf_slot_q[SLOT_W+:SLOT_W];

  pzl_ram_1r1w #(
      .WIDTH(2 * PZL_MF_HIST_W),
      .DEPTH(NUM_CARRIERS)
  ) u_history (
      .clk    (clk),
      .rd_en  (ing_valid),
      .rd_addr(ing_slot),
      .rd_data({mf_history_q_s1, mf_history_i_s1}),
      .wr_en  (mf_valid_q[2]),
      .wr_addr(mf_slot_s2),
      .wr_data({mf_history_q_s2, mf_history_i_s2})
  );

  // rails
  pzl_mf_rail #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_rail_i (
      .clk            (clk),
      .rst_n          (rst_n),
      .mf_valid_s0    (ing_valid),
      .mf_first_s0    (ing_first),
      .mf_sample_s0   (ing_i),
      .mf_history_s1  (mf_history_i_s1),
      .mf_history_s2  (mf_history_i_s2),
      .mf_coef_s3     (mf_coef_s3),
      .mf_filtered_s12(mf_i)
  );

  pzl_mf_rail #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_rail_q (
      .clk            (clk),
      .rst_n          (rst_n),
      .mf_valid_s0    (ing_valid),
      .mf_first_s0    (ing_first),
      .mf_sample_s0   (ing_q),
      .mf_history_s1  (mf_history_q_s1),
      .mf_history_s2  (mf_history_q_s2),
      .mf_coef_s3     (mf_coef_s3),
      .mf_filtered_s12(mf_q)
  );

  // next cycle's token, for the read one cycle ahead in pzl_interp
  assign mf_pre_valid = mf_valid_q[LAST_STAGE-1];
  assign mf_pre_slot = mf_slot_q[(LAST_STAGE-2)*SLOT_W+:SLOT_W];

  assign mf_valid = mf_valid_q[LAST_STAGE];
  assign mf_slot = mf_slot_q[(LAST_STAGE-1)*SLOT_W+:SLOT_W];
  assign mf_first = mf_first_q[LAST_STAGE];
  assign mf_scnt = mf_scnt_q[(LAST_STAGE-1)*PZL_SCNT_W+:PZL_SCNT_W];

endmodule
