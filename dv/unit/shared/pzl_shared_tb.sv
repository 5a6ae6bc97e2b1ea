module pzl_shared_tb;

  localparam TIMEOUT_CYCLES = 100000;
  localparam RESET_TRIALS = 200;

  reg  clk = 1'b0;
  reg  rst_n = 1'b0;
  reg  reset_in = 1'b0;
  wire reset_out;
  wire [2:0] done;
  int  errors[3];
  int  reset_errors = 0;
  int  high_edges = 0;
  int  total_errors;

  always #5 clk = ~clk;

  pzl_arbiter_tb_case #(.WIDTH(8),  .SEED(21)) u_arbiter_8  (.clk(clk), .rst_n(rst_n), .done(done[0]), .errors(errors[0]));
  pzl_arbiter_tb_case #(.WIDTH(32), .SEED(22)) u_arbiter_32 (.clk(clk), .rst_n(rst_n), .done(done[1]), .errors(errors[1]));
  pzl_arbiter_tb_case #(.WIDTH(2),  .SEED(23)) u_arbiter_2  (.clk(clk), .rst_n(rst_n), .done(done[2]), .errors(errors[2]));

  pzl_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (reset_in),
      .rst_n_out(reset_out)
  );

  // rising edges seen with the reset input high since it was last asserted
  always @(posedge clk or negedge reset_in) begin
    if (!reset_in) high_edges <= 0;
    else high_edges <= high_edges + 1;
  end

  always @(negedge clk) begin
    if (reset_out !== (high_edges >= 2)) begin
      $display("ERROR reset sync: output %b after %0d edges with the input high", reset_out, high_edges);
      reset_errors++;
    end
  end

  // reset input toggled at random even times, which never fall on a clock edge
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    #1;
    for (int trial = 0; trial < RESET_TRIALS; trial++) begin
      repeat ($urandom_range(20, 1)) #2;
      reset_in = 1'b1;
      repeat ($urandom_range(30, 1)) #2;
      reset_in = 1'b0;
      #2;
      if (reset_out !== 1'b0) begin
        $display("ERROR reset sync: output still high after the input fell");
        reset_errors++;
      end
    end
    reset_in = 1'b1;
  end

  initial begin
    fork
      wait (&done);
      repeat (TIMEOUT_CYCLES) @(posedge clk);
    join_any
    if (!(&done)) begin
      $fatal(1, "FAIL: unit-shared timed out");
    end
    total_errors = reset_errors;
    foreach (errors[i]) total_errors += errors[i];
    $display("reset sync: %0d trials, %0d errors", RESET_TRIALS, reset_errors);
    if (total_errors != 0) begin
      $fatal(1, "FAIL: unit-shared, %0d errors", total_errors);
    end
    $display("PASS: unit-shared");
    $finish;
  end

endmodule
