module pzl_recip #(
    parameter W = 16
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [W-1:0] in_divisor,
    output wire         out_valid,
    output wire [W-1:0] out_quotient
);

  // dividend 2^(2W-1) - 1: the top half is 2^(W-1) - 1, every lower bit is one
  localparam [W-1:0] REM_START = (1 << (W - 1)) - 1;

  reg  [    W:1] valid_pipe;
  wire [  W-1:0] valid_stage;
  wire [W*W-1:0] rem_pipe;
  wire [(W-1)*W-1:0] quotient_pipe;
  wire [W*W-1:0] divisor_pipe;

  assign valid_stage         = {valid_pipe[W-1:1], in_valid};
  assign rem_pipe[0+:W]      = REM_START;
  assign quotient_pipe[0+:W-1] = {(W - 1) {1'b0}};
  assign divisor_pipe[0+:W]  = in_divisor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {W{1'b0}};
    end else begin
      valid_pipe <= valid_stage;
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < W; stage = stage + 1) begin : g_stage
      wire [W-1:0] rem_in;
      // an inner stage has fewer quotient bits than the word
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W-2:0] quotient_in;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [W-1:0] divisor_in;
      wire [  W:0] rem_shifted;
      wire [W+1:0] difference;
      wire         take;

      assign rem_in      = rem_pipe[stage*W+:W];
      assign quotient_in = quotient_pipe[stage*(W-1)+:W-1];
      assign divisor_in  = divisor_pipe[stage*W+:W];
      assign rem_shifted = {rem_in, 1'b1};
      assign difference  = {1'b0, rem_shifted} - {2'b00, divisor_in};
      assign take        = !difference[W+1];

      if (stage < W - 1) begin : g_inner
        // the remainder stays below the divisor
        reg [W-1:0] rem_q;
        reg [W-2:0] quotient_q;
        reg [W-1:0] divisor_q;

        always @(posedge clk) begin
          if (valid_stage[stage]) begin
            rem_q      <= take ? difference[W-1:0] : rem_shifted[W-1:0];
            quotient_q <= {quotient_in[W-3:0], take};
            divisor_q  <= divisor_in;
          end
        end

        assign rem_pipe[(stage+1)*W+:W]      = rem_q;
        assign quotient_pipe[(stage+1)*(W-1)+:W-1] = quotient_q;
        assign divisor_pipe[(stage+1)*W+:W]  = divisor_q;
      end else begin : g_last
        reg [W-1:0] quotient_q;

        always @(posedge clk) begin
          if (valid_stage[stage]) begin
            quotient_q <= {quotient_in, take};
          end
        end

        assign out_quotient = quotient_q;
      end
    end
  endgenerate

  assign out_valid = valid_pipe[W];

endmodule
