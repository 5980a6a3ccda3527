module npl_sfd_match #(
    parameter ZS_W = 16,
    parameter E_W  = 33
) (
    clk,
    rst_n,
    srst,
    in_accum,
    symbol_done,
    classify,
    sym_class,
    z_i,
    z_q,
    energy,
    energy_avg,
    have_ref,
    hist_count,
    frm_nsfd,
    hif_sfd_tbl,
    cfg_max_err,
    cfg_soft_k,
    decided,
    match_now
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sfd_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire in_accum;
  input wire symbol_done;
  input wire classify;
  input wire [NPL_CLASS_W-1:0] sym_class;
  input wire signed [ZS_W-1:0] z_i;
  input wire signed [ZS_W-1:0] z_q;
  input wire [E_W-1:0] energy;
  input wire [E_W-1:0] energy_avg;
  input wire have_ref;
  input wire [4:0] hist_count;
  input wire [NPL_FRM_NSFD_W-1:0] frm_nsfd;
  input wire [NPL_SFD_MAX*NPL_TERN_W-1:0] hif_sfd_tbl;
  input wire [NPL_SFD_MAX_ERR_W-1:0] cfg_max_err;
  input wire [NPL_SFD_SOFT_K_W-1:0] cfg_soft_k;
  output wire decided;
  output wire match_now;

  integer entry;
  localparam C_W = ZS_W + 5;
  localparam ES_W = E_W + 4;
  localparam CC_W = 2 * C_W;
  localparam AN_W = 12;
  localparam EN_W = 20;
  localparam CN_W = 20;
  localparam L_W = EN_W + 4;

  // values and classes of the classified symbols, newest first
  localparam GUARD = 2;
  reg [NPL_CLASS_W-1:0] hist_class[0:NPL_SFD_MAX+GUARD-1];
  reg signed [ZS_W-1:0] hist_z_i[0:NPL_SFD_MAX-1];
  reg signed [ZS_W-1:0] hist_z_q[0:NPL_SFD_MAX-1];
  reg [E_W-1:0] hist_energy[0:NPL_SFD_MAX-1];

  always @(posedge clk) begin
    if (classify) begin
      hist_class[0] <= sym_class;
      for (entry = 1; entry < NPL_SFD_MAX + GUARD; entry = entry + 1) hist_class[entry] <= hist_class[entry-1];
      hist_z_i[0] <= z_i;
      hist_z_q[0] <= z_q;
      hist_energy[0] <= energy;
      for (entry = 1; entry < NPL_SFD_MAX; entry = entry + 1) begin
        hist_z_i[entry] <= hist_z_i[entry-1];
        hist_z_q[entry] <= hist_z_q[entry-1];
        hist_energy[entry] <= hist_energy[entry-1];
      end
    end
  end

  // Entry e of the table meets the symbol N_sfd - 1 - e places before the newest. The table
  // and N_sfd cannot change while a receive is armed, so the class that each stored symbol
  // must match is decoded a cycle ahead and registered, off the path from the history.
  reg [NPL_SFD_MAX*NPL_CLASS_W-1:0] slot_class_next;
  reg [NPL_SFD_MAX-1:0] slot_used_next;
  reg [NPL_SFD_MAX+GUARD-1:0] slot_guard_next;
  reg [3:0] table_entry;

  always @(*) begin
    for (entry = 0; entry < NPL_SFD_MAX; entry = entry + 1) begin
      table_entry = frm_nsfd[3:0] - 4'd1 - entry[3:0];
      slot_used_next[entry] = entry[4:0] < frm_nsfd;
      slot_class_next[NPL_CLASS_W*entry+:NPL_CLASS_W] =
          slot_used_next[entry] ? hif_sfd_tbl[NPL_CLASS_W*table_entry+:NPL_CLASS_W] : NPL_CLASS_ZERO;
    end
    for (entry = 0; entry < NPL_SFD_MAX + GUARD; entry = entry + 1) begin
      slot_guard_next[entry] = (entry[4:0] == frm_nsfd[4:0]) || (entry[4:0] == frm_nsfd[4:0] + 5'd1);
    end
  end

  reg [NPL_SFD_MAX*NPL_CLASS_W-1:0] slot_class;
  reg [NPL_SFD_MAX-1:0] slot_used;
  reg [NPL_SFD_MAX+GUARD-1:0] slot_guard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_class <= {NPL_SFD_MAX * NPL_CLASS_W{1'b0}};
      slot_used  <= {NPL_SFD_MAX{1'b0}};
      slot_guard <= {NPL_SFD_MAX + GUARD{1'b0}};
    end else begin
      slot_class <= slot_class_next;
      slot_used  <= slot_used_next;
      slot_guard <= slot_guard_next;
    end
  end

  // stage 6: sums over each group of four entries
  localparam GROUPS = NPL_SFD_MAX / 4;
  localparam GC_W = ZS_W + 3;
  localparam GE_W = E_W + 2;
  integer group;
  reg signed [GC_W-1:0] group_i[0:GROUPS-1];
  reg signed [GC_W-1:0] group_q[0:GROUPS-1];
  reg [GE_W-1:0] group_energy[0:GROUPS-1];
  reg [2:0] group_weight[0:GROUPS-1];
  reg [2:0] group_errors[0:GROUPS-1];
  reg guard_ok;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_i[group] = {GC_W{1'b0}};
      group_q[group] = {GC_W{1'b0}};
      group_energy[group] = {GE_W{1'b0}};
      group_weight[group] = 3'd0;
      group_errors[group] = 3'd0;
      for (entry = 4 * group; entry < 4 * group + 4; entry = entry + 1) begin
        if (slot_used[entry]) begin
          if (hist_class[entry] != slot_class[NPL_CLASS_W*entry+:NPL_CLASS_W])
            group_errors[group] = group_errors[group] + 3'd1;
          group_energy[group] = group_energy[group] + {2'd0, hist_energy[entry]};
          case (slot_class[NPL_CLASS_W*entry+:NPL_CLASS_W])
            NPL_CLASS_POS: begin
              group_i[group] = group_i[group] + {{3{hist_z_i[entry][ZS_W-1]}}, hist_z_i[entry]};
              group_q[group] = group_q[group] + {{3{hist_z_q[entry][ZS_W-1]}}, hist_z_q[entry]};
              group_weight[group] = group_weight[group] + 3'd1;
            end
            NPL_CLASS_NEG: begin
              group_i[group] = group_i[group] - {{3{hist_z_i[entry][ZS_W-1]}}, hist_z_i[entry]};
              group_q[group] = group_q[group] - {{3{hist_z_q[entry][ZS_W-1]}}, hist_z_q[entry]};
              group_weight[group] = group_weight[group] + 3'd1;
            end
            default: ;
          endcase
        end
      end
    end
    guard_ok = 1'b1;
    for (entry = 0; entry < NPL_SFD_MAX + GUARD; entry = entry + 1) begin
      if (slot_guard[entry] && hist_class[entry] == NPL_CLASS_ZERO) guard_ok = 1'b0;
    end
  end

  reg signed [GC_W-1:0] group_i_s6[0:GROUPS-1];
  reg signed [GC_W-1:0] group_q_s6[0:GROUPS-1];
  reg [GE_W-1:0] group_energy_s6[0:GROUPS-1];
  reg [2:0] group_weight_s6[0:GROUPS-1];
  reg [2:0] group_errors_s6[0:GROUPS-1];
  reg [E_W-1:0] reference_s6;
  reg guard_s6;

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_i_s6[group]      <= group_i[group];
      group_q_s6[group]      <= group_q[group];
      group_energy_s6[group] <= group_energy[group];
      group_weight_s6[group] <= group_weight[group];
      group_errors_s6[group] <= group_errors[group];
    end
    reference_s6 <= energy_avg;
    guard_s6     <= guard_ok;
  end

  // stage 7: pattern sum, window energy, reference energy and the count of class errors
  reg signed [C_W-1:0] pattern_i;
  reg signed [C_W-1:0] pattern_q;
  reg [ES_W-1:0] window_energy;
  reg [4:0] pattern_weight;
  reg [4:0] mismatches;

  always @(*) begin
    pattern_i = {C_W{1'b0}};
    pattern_q = {C_W{1'b0}};
    window_energy = {ES_W{1'b0}};
    pattern_weight = 5'd0;
    mismatches = 5'd0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      pattern_i = pattern_i + {{(C_W - GC_W) {group_i_s6[group][GC_W-1]}}, group_i_s6[group]};
      pattern_q = pattern_q + {{(C_W - GC_W) {group_q_s6[group][GC_W-1]}}, group_q_s6[group]};
      window_energy = window_energy + {{(ES_W - GE_W) {1'b0}}, group_energy_s6[group]};
      pattern_weight = pattern_weight + {2'd0, group_weight_s6[group]};
      mismatches = mismatches + {2'd0, group_errors_s6[group]};
    end
  end

  reg classify_s5;
  reg accum_s5;
  reg classify_s6;
  reg accum_s6;
  reg classify_s7;
  reg accum_s7;
  reg classify_s8;
  reg accum_s8;
  reg classify_s9;
  reg accum_s9;
  reg signed [C_W-1:0] pattern_i_s7;
  reg signed [C_W-1:0] pattern_q_s7;
  reg [ES_W-1:0] window_energy_s7;
  reg [E_W-1:0] reference_s7;
  reg [4:0] weight_s7;
  reg guard_s7;
  reg hard_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      classify_s5 <= 1'b0;
      accum_s5    <= 1'b0;
      classify_s6 <= 1'b0;
      accum_s6    <= 1'b0;
      classify_s7 <= 1'b0;
      accum_s7    <= 1'b0;
      classify_s8 <= 1'b0;
      accum_s8    <= 1'b0;
      classify_s9 <= 1'b0;
      accum_s9    <= 1'b0;
    end else if (srst || !in_accum) begin
      classify_s5 <= 1'b0;
      accum_s5    <= 1'b0;
      classify_s6 <= 1'b0;
      accum_s6    <= 1'b0;
      classify_s7 <= 1'b0;
      accum_s7    <= 1'b0;
      classify_s8 <= 1'b0;
      accum_s8    <= 1'b0;
      classify_s9 <= 1'b0;
      accum_s9    <= 1'b0;
    end else begin
      classify_s5 <= classify;
      accum_s5    <= symbol_done;
      classify_s6 <= classify_s5;
      accum_s6    <= accum_s5;
      classify_s7 <= classify_s6;
      accum_s7    <= accum_s6;
      classify_s8 <= classify_s7;
      accum_s8    <= accum_s7;
      classify_s9 <= classify_s8;
      accum_s9    <= accum_s8;
    end
  end

  always @(posedge clk) begin
    pattern_i_s7     <= pattern_i;
    pattern_q_s7     <= pattern_q;
    window_energy_s7 <= window_energy;
    reference_s7     <= reference_s6;
    weight_s7        <= pattern_weight;
    guard_s7         <= guard_s6;
    hard_s7          <= mismatches <= {3'd0, cfg_max_err};
  end

  // stage 8: every energy shifted by the amount that brings the reference under 2^12
  function [5:0] top_bit;
    input [E_W-1:0] value;
    integer b;
    begin
      top_bit = 6'd0;
      for (b = 0; b < E_W; b = b + 1) begin
        if (value[b]) top_bit = b[5:0];
      end
    end
  endfunction

  wire [5:0] reference_top = top_bit(reference_s7);
  wire [5:0] norm_shift = (reference_top > 6'd10) ? reference_top - 6'd10 : 6'd0;
  wire [CC_W-1:0] pattern_energy = pattern_i_s7 * pattern_i_s7 + pattern_q_s7 * pattern_q_s7;
  wire [E_W-1:0] reference_moved = reference_s7 >> norm_shift;
  wire [ES_W-1:0] window_moved = window_energy_s7 >> norm_shift;
  wire [CC_W-1:0] pattern_moved = pattern_energy >> norm_shift;
  reg [AN_W-1:0] reference_s8;
  reg [EN_W-1:0] window_s8;
  reg [CN_W-1:0] pattern_s8;
  reg [4:0] weight_s8;
  reg guard_s8;
  reg hard_s8;

  always @(posedge clk) begin
    reference_s8 <= reference_moved[AN_W-1:0];
    window_s8    <= (window_moved >= (1 << EN_W)) ? {EN_W{1'b1}} : window_moved[EN_W-1:0];
    pattern_s8   <= (pattern_moved >= (1 << CN_W)) ? {CN_W{1'b1}} : pattern_moved[CN_W-1:0];
    weight_s8    <= weight_s7;
    guard_s8     <= guard_s7;
    hard_s8      <= hard_s7;
  end

  // stage 9: with A the reference, E the window energy, c the pattern sum and K its weight, the squared
  // distance E - 2 sqrt(A) |c| + K A is at most SOFT_K N_sfd A / 32 when 32 E + (32 K - SOFT_K N_sfd) A is
  // negative or its square is at most 4096 A |c|^2. The pattern sum must also reach half of K sqrt(A), and the
  // two symbols before the window must be classified nonzero, so that no window without preamble energy
  // matches by distance. A match by the count of class errors needs neither.
  // SOFT_K and N_sfd are locked while a receive is armed, so their product is registered
  reg [8:0] limit_weight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) limit_weight <= 9'd0;
    else limit_weight <= cfg_soft_k * frm_nsfd[4:0];
  end

  wire signed [10:0] excess_weight = $signed({1'b0, weight_s8, 5'd0}) - $signed({2'b00, limit_weight});
  wire signed [L_W+8:0] excess = $signed({8'd0, window_s8, 5'd0}) + excess_weight * $signed({1'b0, reference_s8});
  wire [AN_W+CN_W-1:0] pattern_product = reference_s8 * pattern_s8;
  wire [AN_W+9:0] floor_product = weight_s8 * weight_s8 * reference_s8;
  reg excess_neg_s9;
  reg [2*(L_W+8)-1:0] excess_sq_s9;
  reg [AN_W+CN_W+11:0] pattern_bound_s9;
  reg floor_ok_s9;
  reg guard_s9;
  reg hard_s9;
  reg reference_ok_s9;

  always @(posedge clk) begin
    excess_neg_s9    <= excess[L_W+8];
    excess_sq_s9     <= excess[L_W+7:0] * excess[L_W+7:0];
    pattern_bound_s9 <= {pattern_product, 12'd0};
    floor_ok_s9      <= {pattern_s8, 2'b00} >= floor_product;
    guard_s9         <= guard_s8;
    hard_s9          <= hard_s8;
    reference_ok_s9  <= reference_s8 != {AN_W{1'b0}};
  end

  wire close_enough = excess_neg_s9 ||
                      (excess_sq_s9 <= {{(2 * (L_W + 8) - AN_W - CN_W - 12) {1'b0}}, pattern_bound_s9});
  wire soft_match = have_ref && reference_ok_s9 && (hist_count >= frm_nsfd + GUARD) && guard_s9 && floor_ok_s9 &&
                    close_enough;
  wire hard_match = (hist_count >= frm_nsfd) && hard_s9;
  assign match_now = classify_s9 && in_accum && (hard_match || soft_match);
  assign decided = accum_s9;

  wire unused_bits = &{1'b0, reference_moved[E_W-1:AN_W]};

endmodule
