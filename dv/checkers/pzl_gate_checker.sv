module pzl_gate_checker #(
    parameter BANKS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [BANKS-1:0] enable,
    input logic [BANKS-1:0] captured
);

  // captured is the ungated valid flop of the bank, so it rises only after an edge that loaded a token
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic enable_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
      end else begin
        enable_q <= enable[bank];
      end
    end

    pzl_gate_token_captured :
    assert property (@(posedge clk) disable iff (!rst_n) captured[bank] |-> enable_q)
    else $error("pzl_gate_checker: %m bank %0d captured a token with its gate closed", bank);
  end

endmodule

bind pzl_ingress pzl_gate_checker #(
    .BANKS(7)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  ({
      u_gate_s7.enable,
      u_gate_s6.enable,
      u_gate_s5.enable,
      u_gate_s4.enable,
      u_gate_s3.enable,
      u_gate_s2.enable,
      u_gate_s1.enable
    }),
    .captured({
      ing_token_s7, ing_token_s6, ing_token_s5, ing_token_s4, ing_token_s3, ing_token_s2, ing_process_s1
    })
);

bind pzl_interp pzl_gate_checker #(
    .BANKS(4)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  ({u_gate_s4.enable, u_gate_s3.enable, u_gate_s2.enable, u_gate_s1.enable}),
    .captured({valid_s4, valid_s3, valid_s2, valid_s1})
);

bind pzl_mf pzl_gate_checker #(
    .BANKS(1)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  (u_gate_s3.enable),
    .captured(mf_valid_q[3])
);

bind pzl_ted pzl_gate_checker #(
    .BANKS(1)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  (u_gate_s21.enable),
    .captured(valid_s21)
);

bind pzl_ted_entry pzl_gate_checker #(
    .BANKS(1)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  (u_gate_s1.enable),
    .captured(valid_s1)
);

bind pzl_ted_detect pzl_gate_checker #(
    .BANKS(4)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  ({u_gate_s25.enable, u_gate_s24.enable, u_gate_s23.enable, u_gate_s22.enable}),
    .captured({valid_s25, valid_s24, valid_s23, valid_s22})
);

bind pzl_ted_loop pzl_gate_checker #(
    .BANKS(6)
) u_pzl_gate_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  ({
      u_gate_s30.enable,
      u_gate_s29.enable,
      u_gate_s28.enable,
      u_gate_s27.enable,
      u_gate_s26.enable,
      u_gate_s25.enable
    }),
    .captured({valid_s30, valid_s29, valid_s28, valid_s27, valid_s26, valid_s25})
);
