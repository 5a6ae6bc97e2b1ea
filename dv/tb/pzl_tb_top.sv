`timescale 1ns / 1ps

module pzl_tb_top;

  parameter NUM_CARRIERS = 8;
  localparam SLOT_W = $clog2(NUM_CARRIERS);

  logic clk = 1'b1;
  always #1.176 clk = ~clk;

  pzl_tb_if bus (.clk(clk));

  pzl_demod #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
    .clk(clk),
    .rst_n(bus.rst_n),
    .s_axis_tvalid(bus.s_tvalid),
    .s_axis_tready(bus.s_tready),
    .s_axis_tdata(bus.s_tdata),
    .s_axis_tuser(bus.s_tuser[SLOT_W-1:0]),
    .psel(bus.psel),
    .penable(bus.penable),
    .pwrite(bus.pwrite),
    .paddr(bus.paddr),
    .pwdata(bus.pwdata),
    .pstrb(bus.pstrb),
    .pprot(bus.pprot),
    .prdata(bus.prdata),
    .pready(bus.pready),
    .pslverr(bus.pslverr),
    .m_axis_tvalid(bus.m_tvalid),
    .m_axis_tready(bus.m_tready),
    .m_axis_tdata(bus.m_tdata),
    .irq(bus.irq)
  );

  // a real falling edge, so that the asynchronous reset acts on random initial state
  initial begin
    bus.rst_n = 1'b1;
    @(negedge clk);
    bus.rst_n = 1'b0;
  end

  // Start the synchronizer released, so that the falling rst_n reaches every flop behind it as a
  // falling edge, as the level-sensitive reset does in silicon. Every other flop keeps its random
  // initial value, and every check holds from the first rising edge.
  initial begin
    dut.u_reset_sync.reset_meta = 1'b1;
    dut.u_reset_sync.reset_sync = 1'b1;
  end

  initial begin
    pzl_tb_tests_pkg::run(bus, NUM_CARRIERS);
  end

endmodule
