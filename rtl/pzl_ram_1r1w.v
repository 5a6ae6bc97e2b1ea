module pzl_ram_1r1w #(
    parameter WIDTH = 16,
    parameter DEPTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0]         rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT);

  // tile choice by depth, deeper arrays are banked 128x64 tiles
  localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
  localparam TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam NUM_BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam NUM_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = NUM_COLUMNS * TILE_WIDTH;
  localparam FULL_ADDR_W = TILE_ADDR_W + BANK_W;

  genvar row;
  genvar bank;
  genvar column;

  generate
    if (!USE_MACRO) begin : g_flops

      wire [WIDTH*DEPTH-1:0] row_data;
      wire                   rd_clk;
      reg  [      WIDTH-1:0] rd_data_q;

      // each row and the read register clock only when they load
      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW_ADDR = row;

        wire            row_wr_en;
        wire            row_clk;
        reg [WIDTH-1:0] row_q;

        assign row_wr_en = wr_en && (wr_addr == ROW_ADDR);

        pzl_clock_gate u_row_gate (
            .clk        (clk),
            .enable     (row_wr_en),
            .test_enable(1'b0),
            .gated_clk  (row_clk)
        );

        always @(posedge row_clk) begin
          row_q <= wr_data;
        end

        assign row_data[row*WIDTH+:WIDTH] = row_q;
      end

      pzl_clock_gate u_rd_gate (
          .clk        (clk),
          .enable     (rd_en),
          .test_enable(1'b0),
          .gated_clk  (rd_clk)
      );

      always @(posedge rd_clk) begin
        rd_data_q <= row_data[rd_addr*WIDTH+:WIDTH];
      end

      assign rd_data = rd_data_q;

    end else begin : g_macro

      wire [    FULL_ADDR_W-1:0] rd_addr_full;
      wire [    FULL_ADDR_W-1:0] wr_addr_full;
      wire [         BANK_W-1:0] rd_bank;
      wire [         BANK_W-1:0] wr_bank;
      wire [    TILE_ADDR_W-1:0] rd_tile_addr;
      wire [    TILE_ADDR_W-1:0] wr_tile_addr;
      wire [          ROW_W-1:0] wr_data_padded;
      wire [     TILE_WIDTH-1:0] tile_mask;
      wire [NUM_BANKS*ROW_W-1:0] bank_rd_data;
      reg  [         BANK_W-1:0] rd_bank_q;

      // address split
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_extend
        assign rd_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_addr_direct
        assign rd_addr_full = rd_addr;
        assign wr_addr_full = wr_addr;
      end

      assign rd_bank      = rd_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
      assign wr_bank      = wr_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
      assign rd_tile_addr = rd_addr_full[TILE_ADDR_W-1:0];
      assign wr_tile_addr = wr_addr_full[TILE_ADDR_W-1:0];

      // unused top columns are written with zero
      assign wr_data_padded[WIDTH-1:0] = wr_data;
      if (ROW_W > WIDTH) begin : g_pad
        assign wr_data_padded[ROW_W-1:WIDTH] = {(ROW_W - WIDTH) {1'b0}};
      end

      assign tile_mask = {TILE_WIDTH{1'b1}};

      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_INDEX = bank;

        wire bank_rd_en;
        wire bank_wr_en;
        wire bank_rclk;
        wire bank_wclk;

        assign bank_rd_en = rd_en && (rd_bank == BANK_INDEX);
        assign bank_wr_en = wr_en && (wr_bank == BANK_INDEX);

        // tiles draw power on every clock edge, so both clocks are gated
        pzl_clock_gate u_rd_gate (
            .clk        (clk),
            .enable     (bank_rd_en),
            .test_enable(1'b0),
            .gated_clk  (bank_rclk)
        );

        pzl_clock_gate u_wr_gate (
            .clk        (clk),
            .enable     (bank_wr_en),
            .test_enable(1'b0),
            .gated_clk  (bank_wclk)
        );

        for (column = 0; column < NUM_COLUMNS; column = column + 1) begin : g_column
          if (TILE_DEPTH == 32) begin : g_tile_32x46
            fakeregfile_32x46 u_tile (
                .rdata_out(bank_rd_data[bank*ROW_W+column*TILE_WIDTH+:TILE_WIDTH]),
                .raddr_in (rd_tile_addr),
                .ren_in   (bank_rd_en),
                .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .waddr_in (wr_tile_addr),
                .wen_in   (bank_wr_en),
                .wmask_in (tile_mask),
                .rclk     (bank_rclk),
                .wclk     (bank_wclk)
            );
          end else if (TILE_DEPTH == 64) begin : g_tile_64x64
            fakeregfile_64x64 u_tile (
                .rdata_out(bank_rd_data[bank*ROW_W+column*TILE_WIDTH+:TILE_WIDTH]),
                .raddr_in (rd_tile_addr),
                .ren_in   (bank_rd_en),
                .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .waddr_in (wr_tile_addr),
                .wen_in   (bank_wr_en),
                .wmask_in (tile_mask),
                .rclk     (bank_rclk),
                .wclk     (bank_wclk)
            );
          end else begin : g_tile_128x64
            fakeregfile_128x64 u_tile (
                .rdata_out(bank_rd_data[bank*ROW_W+column*TILE_WIDTH+:TILE_WIDTH]),
                .raddr_in (rd_tile_addr),
                .ren_in   (bank_rd_en),
                .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .waddr_in (wr_tile_addr),
                .wen_in   (bank_wr_en),
                .wmask_in (tile_mask),
                .rclk     (bank_rclk),
                .wclk     (bank_wclk)
            );
          end
        end
      end

      // read bank select
      always @(posedge clk) begin
        if (rd_en) begin
          rd_bank_q <= rd_bank;
        end
      end

      assign rd_data = bank_rd_data[rd_bank_q*ROW_W+:WIDTH];

    end
  endgenerate

endmodule
