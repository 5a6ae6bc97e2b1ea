module pzl_arbiter_tb_case #(
    parameter WIDTH = 8,
    parameter CYCLES = 20000,
    parameter SEED = 1
) (
    input  wire clk,
    input  wire rst_n,
    output reg  done,
    output int  errors
);

  localparam INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  reg  [  WIDTH-1:0] request = '0;
  reg                advance = 1'b0;
  wire [  WIDTH-1:0] grant;
  wire [INDEX_W-1:0] grant_index;

  int pointer = 0;
  int cycle = 0;
  int grants_checked = 0;
  int request_density = 1;

  pzl_rr_arbiter #(
      .WIDTH(WIDTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // first requester at or after the pointer, wrapping
  function automatic int expected_index(input [WIDTH-1:0] requests, input int start);
    for (int offset = 0; offset < WIDTH; offset++) begin
      if (requests[(start+offset)%WIDTH]) return (start + offset) % WIDTH;
    end
    return -1;
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    void'($urandom(SEED));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (advance && (|request)) pointer <= (expected_index(request, pointer) + 1) % WIDTH;

      // sparse, dense and single-requester phases
      if (cycle % 2000 == 0) request_density <= $urandom_range(3, 0);
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        case (request_density)
          0: request[bit_index] <= ($urandom_range(15, 0) == 0);
          1: request[bit_index] <= ($urandom_range(1, 0) == 0);
          2: request[bit_index] <= ($urandom_range(7, 0) != 0);
          default: request[bit_index] <= (bit_index == $urandom_range(WIDTH - 1, 0));
        endcase
      end
      advance <= ($urandom_range(3, 0) != 0);

      if (cycle == CYCLES) begin
        if (grants_checked < CYCLES / 4) begin
          $display("ERROR arbiter %0d: only %0d grants checked", WIDTH, grants_checked);
          errors++;
        end
        $display("arbiter %0d: %0d grants checked, %0d errors", WIDTH, grants_checked, errors);
        done <= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      automatic int expected = expected_index(request, pointer);
      if (expected < 0) begin
        if (grant != '0) begin
          $display("ERROR arbiter %0d: cycle %0d grant %b without request", WIDTH, cycle, grant);
          errors++;
        end
      end else begin
        grants_checked++;
        if (grant != (WIDTH'(1) << expected) || int'(grant_index) != expected) begin
          if (errors < 10) begin
            $display("ERROR arbiter %0d: cycle %0d request %b pointer %0d grant %b index %0d, expected %0d",
                     WIDTH, cycle, request, pointer, grant, grant_index, expected);
          end
          errors++;
        end
      end
    end
  end

endmodule
