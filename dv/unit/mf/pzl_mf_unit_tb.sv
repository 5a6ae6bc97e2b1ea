module pzl_mf_unit_tb;

  parameter NUM_CARRIERS = 8;
  parameter SEED = 1;
  parameter NUM_CYCLES = 6000;

  `include "pzl_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam CFG_W = 32;
  localparam MF_LAT = PZL_MF_LAT;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  reg ing_valid = 1'b0;
  reg [SLOT_W-1:0] ing_slot = '0;
  reg ing_first = 1'b0;
  reg ing_apply = 1'b0;
  reg [PZL_SCNT_W-1:0] ing_scnt = '0;
  reg [PZL_IQ_W-1:0] ing_i = '0;
  reg [PZL_IQ_W-1:0] ing_q = '0;
  reg [CFG_W*NUM_CARRIERS-1:0] ctx_shadow_cfg = '0;
  reg [NUM_CARRIERS-1:0] ctx_direct_apply = '0;
  reg ctx_coef_wr_valid = 1'b0;
  reg [PZL_SET_W-1:0] ctx_coef_wr_set = '0;
  reg [4:0] ctx_coef_wr_index = '0;
  reg [PZL_COEF_W-1:0] ctx_coef_wr_data = '0;
  reg [PZL_SET_W-1:0] ctx_coef_rd_set = '0;
  reg [4:0] ctx_coef_rd_index = '0;

  wire [PZL_COEF_W-1:0] mf_coef_rd_data;
  wire mf_valid;
  wire [SLOT_W-1:0] mf_slot;
  wire mf_first;
  wire [PZL_SCNT_W-1:0] mf_scnt;
  wire [PZL_DATA_W-1:0] mf_i;
  wire [PZL_DATA_W-1:0] mf_q;
  wire mf_applied_valid;
  wire [SLOT_W-1:0] mf_applied_slot;
  wire [PZL_SET_W*NUM_CARRIERS-1:0] mf_active_set;

  pzl_mf #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_valid        (ing_valid),
      .ing_slot         (ing_slot),
      .ing_first        (ing_first),
      .ing_apply        (ing_apply),
      .ing_scnt         (ing_scnt),
      .ing_i            (ing_i),
      .ing_q            (ing_q),
      .ctx_shadow_cfg   (ctx_shadow_cfg),
      .ctx_direct_apply (ctx_direct_apply),
      .ctx_coef_wr_valid(ctx_coef_wr_valid),
      .ctx_coef_wr_set  (ctx_coef_wr_set),
      .ctx_coef_wr_index(ctx_coef_wr_index),
      .ctx_coef_wr_data (ctx_coef_wr_data),
      .ctx_coef_rd_set  (ctx_coef_rd_set),
      .ctx_coef_rd_index(ctx_coef_rd_index),
      .mf_coef_rd_data  (mf_coef_rd_data),
      .mf_valid         (mf_valid),
      .mf_slot          (mf_slot),
      .mf_first         (mf_first),
      .mf_scnt          (mf_scnt),
      .mf_i             (mf_i),
      .mf_q             (mf_q),
      .mf_applied_valid (mf_applied_valid),
      .mf_applied_slot  (mf_applied_slot),
      .mf_active_set    (mf_active_set)
  );

  integer log_file;
  integer cycle = 0;
  integer drive = 0;
  reg read_active = 1'b0;
  integer seed_state;

  // carrier bookkeeping of the stimulus
  reg enabled[NUM_CARRIERS];
  reg started[NUM_CARRIERS];
  reg apply_due[NUM_CARRIERS];
  integer last_token[NUM_CARRIERS];
  integer count[NUM_CARRIERS];
  integer shadow_set[NUM_CARRIERS];
  integer active_set_view[NUM_CARRIERS];
  integer set_users[PZL_NUM_SETS];
  integer stop_left = 0;
  integer style = 0;

  function automatic integer rand_range(input integer low, input integer high);
    rand_range = low + ($urandom % (high - low + 1));
  endfunction

  function automatic [PZL_IQ_W-1:0] rand_sample(input integer kind);
    integer value;
    case (kind)
      0: value = rand_range(-2048, 2047);
      1: value = ($urandom % 2) ? 2047 : -2048;
      default: value = rand_range(-600, 600);
    endcase
    rand_sample = value[PZL_IQ_W-1:0];
  endfunction

  // a set is free when no carrier holds it in its shadow or active copy
  function automatic bit set_free(input integer set);
    set_free = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (shadow_set[c] == set || active_set_view[c] == set) set_free = 1'b0;
    end
  endfunction

  task automatic write_coef(input integer set, input integer index, input integer value);
    ctx_coef_wr_valid <= 1'b1;
    ctx_coef_wr_set <= set[PZL_SET_W-1:0];
    ctx_coef_wr_index <= index[4:0];
    ctx_coef_wr_data <= value[PZL_COEF_W-1:0];
  endtask

  task automatic tick();
    @(posedge clk);
    drive = drive + 1;
  endtask

  task automatic set_shadow(input integer carrier, input integer set);
    shadow_set[carrier] = set;
    ctx_shadow_cfg[carrier*CFG_W+PZL_CFG_SET_LSB+:PZL_SET_W] <= set[PZL_SET_W-1:0];
  endtask

  initial begin
    void'($urandom(SEED));
    log_file = $fopen("mf_unit.log", "w");
    $fdisplay(log_file, "N %0d", NUM_CARRIERS);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      enabled[c] = 1'b0;
      started[c] = 1'b0;
      apply_due[c] = 1'b0;
      last_token[c] = -1000;
      count[c] = 0;
      shadow_set[c] = 0;
      active_set_view[c] = 0;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    tick();

    // reset table read back
    for (int set = 0; set < PZL_NUM_SETS; set++) begin
      for (int index = 0; index < 32; index++) begin
        ctx_coef_rd_set <= set[PZL_SET_W-1:0];
        ctx_coef_rd_index <= index[4:0];
        read_active <= 1'b1;
        tick();
      end
    end
    read_active <= 1'b0;

    // random contents for sets 6 and 7, large words included to reach saturation
    for (int set = 6; set < PZL_NUM_SETS; set++) begin
      for (int index = 0; index < 21; index++) begin
        integer value;
        value = (index % 5 == 0) ? (($urandom % 2) ? 32767 : -32768) : rand_range(-12000, 12000);
        write_coef(set, index, value);
        tick();
      end
    end
    ctx_coef_wr_valid <= 1'b0;
    for (int index = 0; index < 32; index++) begin
      ctx_coef_rd_set <= 3'd7;
      ctx_coef_rd_index <= index[4:0];
      read_active <= 1'b1;
      tick();
    end
    for (int index = 0; index < 32; index++) begin
      ctx_coef_rd_set <= 3'd6;
      ctx_coef_rd_index <= index[4:0];
      read_active <= 1'b1;
      tick();
    end
    read_active <= 1'b0;

    // enable every carrier by direct apply
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      set_shadow(c, c % 6);
    end
    tick();
    ctx_direct_apply <= {NUM_CARRIERS{1'b1}};
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      active_set_view[c] = shadow_set[c];
      enabled[c] = 1'b1;
      started[c] = 1'b0;
    end
    tick();
    ctx_direct_apply <= '0;

    for (int step = 0; step < NUM_CYCLES; step++) begin
      integer slot;
      slot = drive % NUM_CARRIERS;
      ing_valid <= 1'b0;
      ing_apply <= 1'b0;
      ing_first <= 1'b0;
      ctx_direct_apply <= '0;

      if (step % 1000 == 0) begin
        style = rand_range(0, 2);
      end

      if (stop_left > 0) begin
        stop_left = stop_left - 1;
      end else if ($urandom % 400 == 0) begin
        stop_left = rand_range(1, 3 * NUM_CARRIERS);
      end else if (enabled[slot] && (drive - last_token[slot] >= NUM_CARRIERS)) begin
        reg [PZL_IQ_W-1:0] sample_i;
        reg [PZL_IQ_W-1:0] sample_q;
        sample_i = rand_sample(style);
        sample_q = rand_sample(style);
        ing_valid <= 1'b1;
        ing_slot <= slot[SLOT_W-1:0];
        ing_first <= !started[slot];
        ing_apply <= apply_due[slot];
        ing_scnt <= count[slot][PZL_SCNT_W-1:0];
        ing_i <= sample_i;
        ing_q <= sample_q;
        if (apply_due[slot]) begin
          active_set_view[slot] = shadow_set[slot];
        end
        apply_due[slot] = 1'b0;
        started[slot] = 1'b1;
        count[slot] = count[slot] + 1;
        last_token[slot] = drive;
      end

      // marked set change on a later token
      if ($urandom % 150 == 0) begin
        integer carrier;
        integer set;
        carrier = rand_range(0, NUM_CARRIERS - 1);
        set = rand_range(0, PZL_NUM_SETS - 1);
        if (enabled[carrier] && !apply_due[carrier]) begin
          set_shadow(carrier, set);
          apply_due[carrier] = 1'b1;
        end
      end

      // disable, then re-enable through a direct apply once drained
      if ($urandom % 500 == 0) begin
        integer carrier;
        carrier = rand_range(0, NUM_CARRIERS - 1);
        if (enabled[carrier] && !apply_due[carrier]) begin
          enabled[carrier] = 1'b0;
        end
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!enabled[c] && (drive - last_token[c] > MF_LAT + 2) && ($urandom % 50 == 0)) begin
          set_shadow(c, rand_range(0, PZL_NUM_SETS - 1));
          ctx_direct_apply[c] <= 1'b1;
          active_set_view[c] = shadow_set[c];
          enabled[c] = 1'b1;
          started[c] = 1'b0;
          count[c] = 0;
          last_token[c] = drive;
        end
      end

      // rewrite a word of a set nobody holds
      ctx_coef_wr_valid <= 1'b0;
      if ($urandom % 20 == 0) begin
        integer set;
        set = rand_range(0, PZL_NUM_SETS - 1);
        if (set_free(set)) begin
          write_coef(set, rand_range(0, 20), rand_range(-32768, 32767));
        end
      end

      tick();
    end

    ing_valid <= 1'b0;
    ctx_direct_apply <= '0;
    ctx_coef_wr_valid <= 1'b0;
    repeat (MF_LAT + 4) tick();

    // final table, unused words included
    for (int set = 0; set < PZL_NUM_SETS; set++) begin
      for (int index = 0; index < 32; index++) begin
        ctx_coef_rd_set <= set[PZL_SET_W-1:0];
        ctx_coef_rd_index <= index[4:0];
        read_active <= 1'b1;
        tick();
      end
    end
    read_active <= 1'b0;
    tick();

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      $fdisplay(log_file, "S %0d %0d", c, mf_active_set[c*PZL_SET_W+:PZL_SET_W]);
    end
    $fdisplay(log_file, "E %0d", cycle);
    $fclose(log_file);
    $finish;
  end

  // every port, sampled in the middle of each cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    logic signed [PZL_COEF_W-1:0] read_word;
    read_word = mf_coef_rd_data;
    if (rst_n && read_active) begin
      $fdisplay(log_file, "R %0d %0d %0d", ctx_coef_rd_set, ctx_coef_rd_index, read_word);
    end
    if (rst_n && ctx_coef_wr_valid) begin
      $fdisplay(log_file, "W %0d %0d %0d %0d", cycle, ctx_coef_wr_set, ctx_coef_wr_index,
                $signed(ctx_coef_wr_data));
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (rst_n && ctx_direct_apply[c]) begin
        $fdisplay(log_file, "D %0d %0d %0d", cycle, c,
                  ctx_shadow_cfg[c*CFG_W+PZL_CFG_SET_LSB+:PZL_SET_W]);
      end
    end
    if (rst_n && ing_valid) begin
      $fdisplay(log_file, "T %0d %0d %0d %0d %0d %0d %0d %0d", cycle, ing_slot, ing_first,
                ing_apply, ing_scnt, ctx_shadow_cfg[ing_slot*CFG_W+PZL_CFG_SET_LSB+:PZL_SET_W],
                $signed(ing_i), $signed(ing_q));
    end
    if (rst_n && mf_valid) begin
      $fdisplay(log_file, "O %0d %0d %0d %0d %0d %0d", cycle, mf_slot, mf_first, mf_scnt,
                $signed(mf_i), $signed(mf_q));
    end
    if (rst_n && mf_applied_valid) begin
      $fdisplay(log_file, "A %0d %0d", cycle, mf_applied_slot);
    end
  end

endmodule
