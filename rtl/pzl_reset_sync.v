module pzl_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg reset_meta;
  reg reset_sync;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      reset_meta <= 1'b0;
      reset_sync <= 1'b0;
    end else begin
      reset_meta <= 1'b1;
      reset_sync <= reset_meta;
    end
  end

  assign rst_n_out = reset_sync;

endmodule
