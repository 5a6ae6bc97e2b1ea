module pzl_demap_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic cpr_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] cpr_slot,
    input logic cpr_apply,
    input logic cpr_tlock,
    input logic cpr_clock,
    input logic dmp_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input logic dmp_apply,
    input logic [23:0] dmp_llr,
    input logic [3:0] dmp_hard,
    input logic [1:0] dmp_mod,
    input logic dmp_tlock,
    input logic dmp_clock,
    input logic dmp_applied_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] dmp_applied_slot,
    input logic valid_d0,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_d0,
    input logic apply_d0
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam SPACING_W = $clog2(SPACING) + 1;

  logic [SPACING_W-1:0] since_read[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        since_read[carrier] <= SPACING_W'(SPACING);
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (valid_d0 && slot_d0 == SLOT_W'(carrier)) begin
          since_read[carrier] <= SPACING_W'(1);
        end else if (since_read[carrier] != SPACING_W'(SPACING)) begin
          since_read[carrier] <= since_read[carrier] + 1'b1;
        end
      end
    end
  end

  pzl_demap_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_d0 |-> since_read[slot_d0] == SPACING_W'(SPACING))
  else $error("pzl_demap: carrier %0d read again after %0d cycles", slot_d0, since_read[slot_d0]);

  // fixed latency
  pzl_demap_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpr_valid |-> ##PZL_DMP_LAT (dmp_valid && dmp_slot == $past(cpr_slot, PZL_DMP_LAT)
                                 && dmp_apply == $past(cpr_apply, PZL_DMP_LAT)
                                 && dmp_tlock == $past(cpr_tlock, PZL_DMP_LAT)
                                 && dmp_clock == $past(cpr_clock, PZL_DMP_LAT)))
  else $error("pzl_demap: token of slot %0d not delivered after %0d cycles", $past(cpr_slot, PZL_DMP_LAT), PZL_DMP_LAT);

  pzl_demap_no_extra_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmp_valid |-> $past(cpr_valid, PZL_DMP_LAT))
  else $error("pzl_demap: token without an input token");

  pzl_demap_apply_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmp_applied_valid == (valid_d0 && apply_d0) && (!dmp_applied_valid || dmp_applied_slot == slot_d0))
  else $error("pzl_demap: apply report does not match the loaded token");

  // unused LLRs and hard bits are zero, and a non-zero LLR agrees with its hard bit
  function automatic logic llr_consistent(input logic [PZL_LLR_W-1:0] llr, input logic hard);
    return (llr == '0) || (llr[PZL_LLR_W-1] == hard);
  endfunction

  function automatic int used_llrs(input logic [1:0] modulation);
    case (modulation)
      PZL_MOD_BPSK: return 1;
      PZL_MOD_QPSK: return 2;
      PZL_MOD_8PSK: return 3;
      default:      return 4;
    endcase
  endfunction

  function automatic logic fields_valid(input logic [23:0] llr, input logic [3:0] hard, input logic [1:0] modulation);
    logic valid;
    valid = 1'b1;
    for (int index = 0; index < PZL_NUM_LLR; index++) begin
      if (index < used_llrs(modulation)) begin
        valid &= llr_consistent(llr[index*PZL_LLR_W+:PZL_LLR_W], hard[index]);
      end else begin
        valid &= (llr[index*PZL_LLR_W+:PZL_LLR_W] == '0) && !hard[index];
      end
    end
    return valid;
  endfunction

  pzl_demap_llr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmp_valid |-> fields_valid(dmp_llr, dmp_hard, dmp_mod))
  else $error("pzl_demap: LLR fields 0x%06h hard 0x%0h inconsistent for MOD %0d", dmp_llr, dmp_hard, dmp_mod);

endmodule

module pzl_demap_rmw_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic [$clog2(NUM_CARRIERS)-1:0] rd_addr,
    input logic wr_en,
    input logic [$clog2(NUM_CARRIERS)-1:0] wr_addr
);

  logic [NUM_CARRIERS-1:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (rd_en && int'(rd_addr) == carrier) begin
          outstanding[carrier] <= 1'b1;
        end else if (wr_en && int'(wr_addr) == carrier) begin
          outstanding[carrier] <= 1'b0;
        end
      end
    end
  end

  // the write of a carrier's word lands before the next read of that word is issued
  pzl_demap_rmw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> !outstanding[rd_addr])
  else $error("pzl_demap %m: word of carrier %0d read again before its write-back", rd_addr);

  pzl_demap_rmw_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_en |-> outstanding[wr_addr])
  else $error("pzl_demap %m: write of carrier %0d without a read", wr_addr);

endmodule

module pzl_demap_avg_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [14:0] count_d1,
    input logic [3:0] shift_d1,
    input logic valid_d2,
    input logic [3:0] weight_d2,
    input logic write_d10,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_d10
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam SLOT_W = $clog2(NUM_CARRIERS);
  localparam SPACING = 2 * NUM_CARRIERS;
  localparam SPACING_W = $clog2(SPACING) + 1;

  logic [SPACING_W-1:0] since_write[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        since_write[carrier] <= SPACING_W'(SPACING);
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (write_d10 && slot_d10 == SLOT_W'(carrier)) begin
          since_write[carrier] <= SPACING_W'(1);
        end else if (since_write[carrier] != SPACING_W'(SPACING)) begin
          since_write[carrier] <= since_write[carrier] + 1'b1;
        end
      end
    end
  end

  pzl_demap_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_d10 |-> since_write[slot_d10] == SPACING_W'(SPACING))
  else $error("pzl_demap: averages of carrier %0d written again after %0d cycles", slot_d10, since_write[slot_d10]);

  // weight 2^-w with w = min(ceil(log2(n + 1)), SHIFT), so the weights of a restart sum to one
  pzl_demap_weight_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_d2 |-> weight_d2 <= $past(shift_d1))
  else $error("pzl_demap: weight shift %0d above EST.SHIFT %0d", weight_d2, $past(shift_d1));

  pzl_demap_weight_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_d2 && $past(count_d1) == '0 |-> weight_d2 == '0)
  else $error("pzl_demap: first symbol after a restart not taken with weight one");

  pzl_demap_weight_ramp :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_d2 && $past(count_d1) != '0 |->
      ((17'(1) << weight_d2) >= 17'($past(count_d1)) + 17'(1) || weight_d2 == $past(shift_d1))
      && (17'(1) << weight_d2) < 17'($past(count_d1)) * 17'(2) + 17'(2))
  else $error("pzl_demap: weight shift %0d wrong for %0d symbols in the average", weight_d2, $past(count_d1));

endmodule

module pzl_demap_est_checker (
    input logic clk,
    input logic rst_n,
    input logic hold_write_d43,
    input logic [4:0] used_exponent_d43
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam MAX_EXPONENT = PZL_DMP_MAX_PAIRS + 15;

  pzl_demap_held_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_write_d43 |-> used_exponent_d43 <= MAX_EXPONENT)
  else $error("pzl_demap: gain exponent %0d out of range", used_exponent_d43);

endmodule

bind pzl_demap pzl_demap_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cpr_valid        (cpr_valid),
    .cpr_slot         (cpr_slot),
    .cpr_apply        (cpr_apply),
    .cpr_tlock        (cpr_tlock),
    .cpr_clock        (cpr_clock),
    .dmp_valid        (dmp_valid),
    .dmp_slot         (dmp_slot),
    .dmp_apply        (dmp_apply),
    .dmp_llr          (dmp_llr),
    .dmp_hard         (dmp_hard),
    .dmp_mod          (dmp_mod),
    .dmp_tlock        (dmp_tlock),
    .dmp_clock        (dmp_clock),
    .dmp_applied_valid(dmp_applied_valid),
    .dmp_applied_slot (dmp_applied_slot),
    .valid_d0         (valid_d0),
    .slot_d0          (slot_d0),
    .apply_d0         (apply_d0)
);

bind pzl_demap_avg pzl_demap_avg_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_avg_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .count_d1 (count_q),
    .shift_d1 (shift_d1),
    .valid_d2 (valid_pipe[2]),
    .weight_d2(weight_d2),
    .write_d10(write_d10),
    .slot_d10 (slot_d10)
);

bind pzl_demap_avg pzl_demap_rmw_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_average_rmw_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (u_average_ram.rd_en),
    .rd_addr(u_average_ram.rd_addr),
    .wr_en  (u_average_ram.wr_en),
    .wr_addr(u_average_ram.wr_addr)
);

bind pzl_demap_est pzl_demap_est_checker u_pzl_demap_est_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .hold_write_d43   (hold_write_d43),
    .used_exponent_d43(used_exponent_d43)
);

bind pzl_demap_est pzl_demap_rmw_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_amp_rmw_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (u_amp_ram.rd_en),
    .rd_addr(u_amp_ram.rd_addr),
    .wr_en  (u_amp_ram.wr_en),
    .wr_addr(u_amp_ram.wr_addr)
);

bind pzl_demap_est pzl_demap_rmw_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_scale_rmw_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (u_scale_ram.rd_en),
    .rd_addr(u_scale_ram.rd_addr),
    .wr_en  (u_scale_ram.wr_en),
    .wr_addr(u_scale_ram.wr_addr)
);
