module pzl_ram_tb_case #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter EXPECT_MACRO = 0,
    parameter CYCLES = 20000,
    parameter SEED = 1
) (
    input  wire clk,
    output reg  done,
    output int  errors
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);

  reg              rd_en = 1'b0;
  reg [ADDR_W-1:0] rd_addr = '0;
  reg              wr_en = 1'b0;
  reg [ADDR_W-1:0] wr_addr = '0;
  reg [ WIDTH-1:0] wr_data = '0;
  wire [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] model[DEPTH];
  bit             written[DEPTH];
  reg [WIDTH-1:0] expected;
  bit             expected_valid = 1'b0;
  int             cycle = 0;
  int             checks = 0;
  int             rclk_count = 0;
  int             wclk_count = 0;
  int             rclk_expected = 0;
  int             wclk_expected = 0;

  pzl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic [WIDTH-1:0] random_word();
    reg [31:0] chunk;
    for (int b = 0; b < WIDTH; b++) begin
      if (b % 32 == 0) chunk = $urandom;
      random_word[b] = chunk[b%32];
    end
  endfunction

  function automatic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    void'($urandom(SEED));
    if (dut.USE_MACRO != EXPECT_MACRO) begin
      $display("ERROR %0dx%0d: macro view %0d, expected %0d", WIDTH, DEPTH, dut.USE_MACRO, EXPECT_MACRO);
      errors++;
    end
  end

  // reference model and stimulus, all updated on the rising edge like the design
  always @(posedge clk) begin
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
    if (rd_en) begin
      expected       <= model[rd_addr];
      expected_valid <= written[rd_addr];
    end
    if (rd_en && (int'(rd_addr) < TILE_DEPTH)) rclk_expected++;
    if (wr_en && (int'(wr_addr) < TILE_DEPTH)) wclk_expected++;

    cycle <= cycle + 1;
    if (cycle < DEPTH) begin
      // fill every word once
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(cycle);
      wr_data <= random_word();
      rd_en   <= (cycle > 0) && ($urandom_range(1, 0) == 1);
      rd_addr <= (cycle > 0) ? ADDR_W'($urandom_range(cycle - 1, 0)) : '0;
    end else if (cycle < DEPTH + CYCLES) begin
      logic [ADDR_W-1:0] next_rd_addr;
      logic [ADDR_W-1:0] next_wr_addr;
      logic              next_rd_en;
      logic              next_wr_en;
      next_rd_en   = ($urandom_range(3, 0) != 0);
      next_wr_en   = ($urandom_range(1, 0) == 1);
      // a quarter of the reads hit the word written in the cycle before
      next_rd_addr = ($urandom_range(3, 0) == 0 && wr_en) ? wr_addr : random_address();
      next_wr_addr = random_address();
      if (next_rd_en && next_wr_en && next_wr_addr == next_rd_addr) begin
        next_wr_addr = ADDR_W'((int'(next_rd_addr) + 1) % DEPTH);
      end
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
    end else begin
      rd_en <= 1'b0;
      wr_en <= 1'b0;
      if (cycle == DEPTH + CYCLES + 4) begin
        if (checks < CYCLES / 2) begin
          $display("ERROR %0dx%0d: only %0d read checks", WIDTH, DEPTH, checks);
          errors++;
        end
        if (EXPECT_MACRO && (rclk_count != rclk_expected || wclk_count != wclk_expected)) begin
          $display("ERROR %0dx%0d: bank 0 clock edges read %0d/%0d write %0d/%0d", WIDTH, DEPTH,
                   rclk_count, rclk_expected, wclk_count, wclk_expected);
          errors++;
        end
        $display("%0dx%0d %s view: %0d read checks, %0d errors", WIDTH, DEPTH,
                 EXPECT_MACRO ? "macro" : "flop", checks, errors);
        done <= 1'b1;
      end
    end
  end

  // read data must match from the cycle after the read until the next read
  always @(negedge clk) begin
    if (expected_valid) begin
      checks++;
      if (rd_data !== expected) begin
        if (errors < 10) begin
          $display("ERROR %0dx%0d: cycle %0d read data %h, expected %h", WIDTH, DEPTH, cycle, rd_data,
                   expected);
        end
        errors++;
      end
    end
  end

  // gated clock edges of bank 0
  if (EXPECT_MACRO) begin : g_clock_count
    always @(posedge dut.g_macro.g_bank[0].bank_rclk) rclk_count++;
    always @(posedge dut.g_macro.g_bank[0].bank_wclk) wclk_count++;
  end

endmodule
