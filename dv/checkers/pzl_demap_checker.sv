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

module pzl_demap_cfg_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [     32*NUM_CARRIERS-1:0] ctx_shadow_cfg,
    input logic [     48*NUM_CARRIERS-1:0] ctx_shadow_apsk,
    input logic                            valid_d0,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_d0,
    input logic                            apply_d0,
    input logic                            head_token_load,
    input logic                            head_read,
    input logic [$clog2(NUM_CARRIERS)-1:0] head_read_slot,
    input logic                            head_load_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] head_load_slot,
    input logic                            valid_d35,
    input logic [$clog2(NUM_CARRIERS)-1:0] slot_d35,
    input logic                            radii_token_load,
    input logic                            radii_read,
    input logic [$clog2(NUM_CARRIERS)-1:0] radii_read_slot,
    input logic                            radii_load_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] radii_load_slot,
    input logic                            dmp_valid,
    input logic [$clog2(NUM_CARRIERS)-1:0] dmp_slot,
    input logic                            dmp_apply
);

  `include "pzl_defs.vh"
  `include "pzl_demap_defs.vh"

  localparam FIELDS_W = 2 + PZL_DMP_APSK_W;

  function automatic logic [FIELDS_W-1:0] shadow_fields(input int carrier);
    return {ctx_shadow_cfg[32*carrier+PZL_CFG_MOD_LSB+:2], ctx_shadow_apsk[carrier*PZL_DMP_APSK_W+:PZL_DMP_APSK_W]};
  endfunction

  // the tile rule on both active-configuration arrays
  pzl_demap_head_same_row :
  assert property (@(posedge clk) !(head_read && head_load_valid && head_read_slot == head_load_slot))
  else $error("pzl_demap: active row %0d read and written in one cycle", head_load_slot);

  pzl_demap_radii_same_row :
  assert property (@(posedge clk) !(radii_read && radii_load_valid && radii_read_slot == radii_load_slot))
  else $error("pzl_demap: radii row %0d read and written in one cycle", radii_load_slot);

  // a token that does not load reads a row written since reset
  logic [NUM_CARRIERS-1:0] head_written;
  logic [NUM_CARRIERS-1:0] radii_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_written  <= '0;
      radii_written <= '0;
    end else begin
      if (head_load_valid) head_written[head_load_slot] <= 1'b1;
      if (radii_load_valid) radii_written[radii_load_slot] <= 1'b1;
    end
  end

  pzl_demap_head_row_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_d0 && !head_token_load |-> head_written[slot_d0])
  else $error("pzl_demap: carrier %0d read an active row never loaded", slot_d0);

  pzl_demap_radii_row_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_d35 && !radii_token_load |-> radii_written[slot_d35])
  else $error("pzl_demap: carrier %0d read a radii row never loaded", slot_d35);

  // the shadows a marked token loads in d0 and again in d35 hold until it leaves
  logic [NUM_CARRIERS-1:0] marked_inside;
  logic [FIELDS_W-1:0]     marked_fields[NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] marked_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_inside <= '0;
    end else begin
      if (dmp_valid && dmp_apply) marked_inside[dmp_slot] <= 1'b0;
      if (valid_d0 && apply_d0) begin
        marked_inside[slot_d0] <= 1'b1;
        marked_fields[slot_d0] <= shadow_fields(int'(slot_d0));
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      marked_changed[carrier] = marked_inside[carrier] && (shadow_fields(carrier) != marked_fields[carrier]);
    end
  end

  pzl_demap_marked_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) marked_changed == '0)
  else $error("pzl_demap: shadow of carriers %b changed under a marked token", marked_changed);

endmodule

// bound at the top, where the commit state is visible
module pzl_demap_owed_checker #(
    parameter NUM_CARRIERS = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] ctx_pending,
    input logic [NUM_CARRIERS-1:0] head_owed,
    input logic [NUM_CARRIERS-1:0] radii_owed
);

  logic [NUM_CARRIERS-1:0] pending_q;
  logic [NUM_CARRIERS-1:0] fell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= ctx_pending;
    end
  end

  assign fell = pending_q & ~ctx_pending;

  pzl_demap_owed_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (fell & (head_owed | radii_owed)) == '0)
  else $error("pzl_demap: pending cleared for carriers %b before their active rows were written",
              fell & (head_owed | radii_owed));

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

bind pzl_demap pzl_demap_cfg_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_cfg_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctx_shadow_cfg  (ctx_shadow_cfg),
    .ctx_shadow_apsk (ctx_shadow_apsk),
    .valid_d0        (valid_d0),
    .slot_d0         (slot_d0),
    .apply_d0        (apply_d0),
    .head_token_load (head_token_load),
    .head_read       (u_head_ram.rd_en),
    .head_read_slot  (u_head_ram.rd_addr),
    .head_load_valid (head_load_valid),
    .head_load_slot  (head_load_slot),
    .valid_d35       (valid_pipe[PZL_DMP_RADII_STAGE]),
    .slot_d35        (slot_d35),
    .radii_token_load(radii_token_load),
    .radii_read      (u_radii_ram.rd_en),
    .radii_read_slot (u_radii_ram.rd_addr),
    .radii_load_valid(radii_load_valid),
    .radii_load_slot (radii_load_slot),
    .dmp_valid       (dmp_valid),
    .dmp_slot        (dmp_slot),
    .dmp_apply       (dmp_apply)
);

bind pzl_demod pzl_demap_owed_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_pzl_demap_owed_checker (
    .clk        (clk),
    .rst_n      (rst_n_sync),
    .ctx_pending(ctx_pending),
    .head_owed  (u_demap.head_owed),
    .radii_owed (u_demap.radii_owed)
);
