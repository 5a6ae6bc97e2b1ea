module pzl_sqrt #(
    parameter W = 16
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           in_valid,
    input  wire [2*W-1:0] in_value,
    output wire           out_valid,
    output wire [  W-1:0] out_root
);

  // stage k consumes input bits [2W-2k-1 -: 2] and leaves a (k+1)-bit root
  reg  [      W:1] valid_pipe;
  wire [    W-1:0] valid_stage;
  wire [  W*W-1:0] rem_pipe;
  wire [  W*W-1:0] root_pipe;
  // the last stage reads only its own input pair
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*W*W-1:0] rest_pipe;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_stage       = {valid_pipe[W-1:1], in_valid};
  assign rem_pipe[0+:W]    = {W{1'b0}};
  assign root_pipe[0+:W]   = {W{1'b0}};
  assign rest_pipe[0+:2*W] = in_value;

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
      wire [W-1:0] root_in;
      wire [  1:0] pair_in;
      wire [W+1:0] rem_shifted;
      wire [W+1:0] trial;
      wire [W+2:0] difference;
      wire         take;

      assign rem_in      = rem_pipe[stage*W+:W];
      assign root_in     = root_pipe[stage*W+:W];
      assign pair_in     = rest_pipe[stage*2*W+2*W-1-:2];
      assign rem_shifted = {rem_in, pair_in};
      assign trial       = {root_in, 2'b01};
      assign difference  = {1'b0, rem_shifted} - {1'b0, trial};
      assign take        = !difference[W+2];

      if (stage < W - 1) begin : g_inner
        // the remainder stays below 2^W until the last stage
        reg [  W-1:0] rem_q;
        reg [  W-1:0] root_q;
        reg [2*W-1:0] rest_q;

        always @(posedge clk) begin
          if (valid_stage[stage]) begin
            rem_q  <= take ? difference[W-1:0] : rem_shifted[W-1:0];
            root_q <= {root_in[W-2:0], take};
            rest_q <= {rest_pipe[stage*2*W+:2*W-2], 2'b00};
          end
        end

        assign rem_pipe[(stage+1)*W+:W]      = rem_q;
        assign root_pipe[(stage+1)*W+:W]     = root_q;
        assign rest_pipe[(stage+1)*2*W+:2*W] = rest_q;
      end else begin : g_last
        reg [W-1:0] root_q;

        always @(posedge clk) begin
          if (valid_stage[stage]) begin
            root_q <= {root_in[W-2:0], take};
          end
        end

        assign out_root = root_q;
      end
    end
  endgenerate

  assign out_valid = valid_pipe[W];

endmodule
