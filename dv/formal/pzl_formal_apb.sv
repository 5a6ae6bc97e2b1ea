module pzl_formal_apb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        request,
    input  wire        request_write,
    input  wire [15:0] request_addr,
    input  wire [31:0] request_data,
    input  wire [ 3:0] request_strb,
    input  wire        pready,
    output reg         psel,
    output reg         penable,
    output reg         pwrite,
    output reg  [15:0] paddr,
    output reg  [31:0] pwdata,
    output reg  [ 3:0] pstrb
);

  // setup phase, then access phase until pready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= 16'd0;
      pwdata  <= 32'd0;
      pstrb   <= 4'd0;
    end else if (psel && !penable) begin
      penable <= 1'b1;
    end else if (psel && penable) begin
      if (pready) begin
        psel    <= 1'b0;
        penable <= 1'b0;
      end
    end else if (request) begin
      psel    <= 1'b1;
      pwrite  <= request_write;
      paddr   <= request_addr;
      pwdata  <= request_data;
      pstrb   <= request_strb;
    end
  end

endmodule
