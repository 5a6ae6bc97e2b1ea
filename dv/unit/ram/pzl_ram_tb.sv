module pzl_ram_tb;

  localparam NUM_CASES = 8;
  localparam TIMEOUT_CYCLES = 100000;

  reg clk = 1'b0;
  wire [NUM_CASES-1:0] done;
  int errors[NUM_CASES];
  int total_errors;

  always #1 clk = ~clk;

  pzl_ram_tb_case #(.WIDTH(480), .DEPTH(8),   .EXPECT_MACRO(0), .SEED(11)) u_480x8   (.clk(clk), .done(done[0]), .errors(errors[0]));
  pzl_ram_tb_case #(.WIDTH(480), .DEPTH(32),  .EXPECT_MACRO(1), .SEED(12)) u_480x32  (.clk(clk), .done(done[1]), .errors(errors[1]));
  pzl_ram_tb_case #(.WIDTH(49),  .DEPTH(128), .EXPECT_MACRO(1), .SEED(13)) u_49x128  (.clk(clk), .done(done[2]), .errors(errors[2]));
  pzl_ram_tb_case #(.WIDTH(49),  .DEPTH(512), .EXPECT_MACRO(1), .SEED(14)) u_49x512  (.clk(clk), .done(done[3]), .errors(errors[3]));
  pzl_ram_tb_case #(.WIDTH(80),  .DEPTH(64),  .EXPECT_MACRO(1), .SEED(15)) u_80x64   (.clk(clk), .done(done[4]), .errors(errors[4]));
  pzl_ram_tb_case #(.WIDTH(12),  .DEPTH(20),  .EXPECT_MACRO(0), .SEED(16)) u_12x20   (.clk(clk), .done(done[5]), .errors(errors[5]));
  pzl_ram_tb_case #(.WIDTH(960), .DEPTH(8),   .EXPECT_MACRO(1), .SEED(17)) u_960x8   (.clk(clk), .done(done[6]), .errors(errors[6]));
  pzl_ram_tb_case #(.WIDTH(960), .DEPTH(32),  .EXPECT_MACRO(1), .SEED(18)) u_960x32  (.clk(clk), .done(done[7]), .errors(errors[7]));

  initial begin
    fork
      wait (&done);
      repeat (TIMEOUT_CYCLES) @(posedge clk);
    join_any
    if (!(&done)) begin
      $fatal(1, "FAIL: unit-ram timed out");
    end
    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    if (total_errors != 0) begin
      $fatal(1, "FAIL: unit-ram, %0d errors", total_errors);
    end
    $display("PASS: unit-ram");
    $finish;
  end

endmodule
