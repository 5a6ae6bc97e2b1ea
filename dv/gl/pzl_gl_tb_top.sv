`timescale 1ns / 1ps

module pzl_gl_tb_top;

  parameter NUM_CARRIERS = 8;
  localparam SLOT_W = $clog2(NUM_CARRIERS);

  logic clk = 1'b1;
  always #1.176 clk = ~clk;

  pzl_tb_if bus (.clk(clk));

  // the netlist has its carrier count built in, so no parameter is passed
  pzl_demod dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .s_axis_tvalid(bus.s_tvalid),
      .s_axis_tready(bus.s_tready),
      .s_axis_tdata (bus.s_tdata),
      .s_axis_tuser (bus.s_tuser[SLOT_W-1:0]),
      .psel         (bus.psel),
      .penable      (bus.penable),
      .pwrite       (bus.pwrite),
      .paddr        (bus.paddr),
      .pwdata       (bus.pwdata),
      .pstrb        (bus.pstrb),
      .pprot        (bus.pprot),
      .prdata       (bus.prdata),
      .pready       (bus.pready),
      .pslverr      (bus.pslverr),
      .m_axis_tvalid(bus.m_tvalid),
      .m_axis_tready(bus.m_tready),
      .m_axis_tdata (bus.m_tdata),
      .irq          (bus.irq)
  );

  // The reset synchronizer is not forced here as in the RTL testbench,
  // because its flops lose their names in the netlist. Flops behind it reset
  // on their clock edges while rst_n is low instead.
  initial begin
    bus.rst_n = 1'b1;
    @(negedge clk);
    bus.rst_n = 1'b0;
  end

  initial begin
    pzl_tb_tests_pkg::run(bus, NUM_CARRIERS);
  end

endmodule
