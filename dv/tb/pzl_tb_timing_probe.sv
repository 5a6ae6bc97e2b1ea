module pzl_tb_timing_probe #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic mf_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] mf_slot,
    input logic mf_first,
    input logic [7:0] mf_scnt,
    input logic itp_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] itp_slot,
    input logic itp_ontime,
    input logic [7:0] itp_scnt,
    input logic ted_corr_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] ted_corr_slot,
    input logic [31:0] ted_corr_value,
    input logic [7:0] ted_corr_target
);

  integer fd = 0;
  string path;

  initial begin
    if ($value$plusargs("TIMING_PROBE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "timing probe: cannot open %s", path);
    end
  end

  // first tokens, interpolants and corrections in cycle order
  always @(posedge clk) begin
    if (fd != 0 && rst_n === 1'b1) begin
      if (mf_valid === 1'b1 && mf_first === 1'b1)
        $fdisplay(fd, "F %0d %0d", mf_slot, mf_scnt);
      if (itp_valid === 1'b1)
        $fdisplay(fd, "I %0d %0d %0d", itp_slot, itp_scnt, itp_ontime);
      if (ted_corr_valid === 1'b1)
        $fdisplay(fd, "C %0d %0d %0d", ted_corr_slot, $signed(ted_corr_value), ted_corr_target);
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule

bind pzl_interp pzl_tb_timing_probe #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_tb_timing_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .mf_valid       (mf_valid),
    .mf_slot        (mf_slot),
    .mf_first       (mf_first),
    .mf_scnt        (mf_scnt),
    .itp_valid      (itp_valid),
    .itp_slot       (itp_slot),
    .itp_ontime     (itp_ontime),
    .itp_scnt       (itp_scnt),
    .ted_corr_valid (ted_corr_valid),
    .ted_corr_slot  (ted_corr_slot),
    .ted_corr_value (ted_corr_value),
    .ted_corr_target(ted_corr_target)
);
