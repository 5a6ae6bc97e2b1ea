module fakeregfile_64x64 (
    rdata_out,
    raddr_in,
    ren_in,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    rclk,
    wclk
);

  parameter BITS = 64;
  parameter WORD_DEPTH = 64;
  parameter ADDR_WIDTH = 6;
  parameter corrupt_mem_on_X_p = 1;

  output reg [BITS-1:0] rdata_out;
  input wire [ADDR_WIDTH-1:0] raddr_in;
  input wire ren_in;
  input wire [BITS-1:0] wdata_in;
  input wire [ADDR_WIDTH-1:0] waddr_in;
  input wire wen_in;
  input wire [BITS-1:0] wmask_in;
  input wire rclk;
  input wire wclk;

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  // masked bits are stored, the vendor model ORs them into the old word instead
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifndef SYNTHESIS
  // both clocks come from one gated clock, so a write in the read's cycle has wen_in high here
  always @(posedge rclk) begin
    if (ren_in && wen_in) begin
      assert (raddr_in != waddr_in)
      else $error("%m: read and write of row %0d in one cycle", raddr_in);
    end
  end
`endif

endmodule
