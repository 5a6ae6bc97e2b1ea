`timescale 1ns / 1ps

module pzl_gl_reset_tb;

  parameter NUM_CARRIERS = 32;
  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam RESET_CYCLES = 8;
  localparam WATCH_CYCLES = 64;
  localparam [31:0] ID_VALUE = 32'h505A4C44;

  reg clk;
  reg rst_n;
  reg psel;
  reg penable;
  reg pwrite;
  reg [15:0] paddr;
  reg s_axis_tvalid;
  reg [23:0] s_axis_tdata;
  reg [SLOT_W-1:0] s_axis_tuser;

  wire s_axis_tready;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire m_axis_tvalid;
  wire [63:0] m_axis_tdata;
  wire irq;

  integer cycle;
  integer errors;

  pzl_demod dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (32'd0),
      .pstrb        (4'hF),
      .pprot        (3'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .irq          (irq)
  );

  always #1.176 clk = ~clk;

  task check_controls;
    input integer expect_low;
    begin
      if (^{s_axis_tready, pready, pslverr, m_axis_tvalid, irq} === 1'bx) begin
        $display("cycle %0d: control output unknown, tready %b pready %b pslverr %b tvalid %b irq %b",
                 cycle, s_axis_tready, pready, pslverr, m_axis_tvalid, irq);
        errors = errors + 1;
      end else if (expect_low && (s_axis_tready || pready || m_axis_tvalid || irq)) begin
        $display("cycle %0d: output high in reset, tready %b pready %b tvalid %b irq %b",
                 cycle, s_axis_tready, pready, m_axis_tvalid, irq);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'd0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = 24'd0;
    s_axis_tuser = {SLOT_W{1'b0}};
    errors = 0;

    // reset from unknown state, outputs low and known while it holds
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle > 0) check_controls(1);
    end
    rst_n = 1'b1;

    // an ID read waits in its access phase from the first cycle after release
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    for (cycle = 0; cycle < WATCH_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      if (psel && penable && pready === 1'b1) begin
        if (prdata !== ID_VALUE || pslverr !== 1'b0) begin
          $display("cycle %0d: ID read returned %h, pslverr %b", cycle, prdata, pslverr);
          errors = errors + 1;
        end
        #0.1;
        psel = 1'b0;
        penable = 1'b0;
      end
      @(negedge clk);
      check_controls(0);
    end
    if (psel) begin
      $display("ID read did not complete within %0d cycles", WATCH_CYCLES);
      errors = errors + 1;
    end

    if (errors == 0) $display("GL RESET PASSED");
    else $display("GL RESET FAILED: %0d errors", errors);
    $finish;
  end

endmodule
