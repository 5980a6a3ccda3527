module npl_fp_joint_level #(
    parameter CIR_TAPS = 1016,
    parameter CW = 16,
    parameter Q_W = 30,
    parameter INV_W = 17,
    parameter SHIFT_W = 6,
    parameter SROW_W = 9
) (
    clk,
    rst_n,
    stop,
    floor_load,
    recip_clear,
    recip_issue,
    recip_wait,
    level_load,
    product_load,
    compare_load,
    thr_load,
    floor_near_flat,
    keep_vld,
    keep_peak_tap,
    keep_peak,
    keep_noise,
    sts_peak,
    sts_peak_tap,
    shift,
    cfg_win,
    cfg_pf,
    cfg_pf_sts,
    cfg_nf_sts,
    cfg_nf_joint,
    cfg_present,
    cfg_fallback,
    recip_done,
    recip_last,
    inv_pre,
    shift_pre,
    inv_sts,
    shift_sts,
    thr_joint,
    thr_own,
    joint,
    peak_present,
    low_joint,
    low_own,
    own_peak,
    pass_low_row,
    pass_span
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam POW_W = 2 * CW;
  localparam TAP_W = NPL_TAP_W;
  localparam STAP_W = TAP_W + 2;
  localparam J_W = Q_W + 1;
  localparam [STAP_W-1:0] TAPS_SIZED = CIR_TAPS[STAP_W-1:0];
  localparam [TAP_W-1:0] TAP_LAST = CIR_TAPS[TAP_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire floor_load;
  input wire recip_clear;
  input wire recip_issue;
  input wire recip_wait;
  input wire level_load;
  input wire product_load;
  input wire compare_load;
  input wire thr_load;
  input wire [LANES*POW_W-1:0] floor_near_flat;
  input wire keep_vld;
  input wire [TAP_W-1:0] keep_peak_tap;
  input wire [POW_W-1:0] keep_peak;
  input wire [POW_W-1:0] keep_noise;
  input wire [POW_W-1:0] sts_peak;
  input wire [TAP_W-1:0] sts_peak_tap;
  input wire signed [1:0] shift;
  input wire [7:0] cfg_win;
  input wire [7:0] cfg_pf;
  input wire [7:0] cfg_pf_sts;
  input wire [7:0] cfg_nf_sts;
  input wire [7:0] cfg_nf_joint;
  input wire [7:0] cfg_present;
  input wire [4:0] cfg_fallback;
  output wire recip_done;
  output wire recip_last;
  output reg [INV_W-1:0] inv_pre;
  output reg [SHIFT_W-1:0] shift_pre;
  output reg [LANES*INV_W-1:0] inv_sts;
  output reg [LANES*SHIFT_W-1:0] shift_sts;
  output reg [J_W-1:0] thr_joint;
  output reg [Q_W-1:0] thr_own;
  output reg joint;
  output reg peak_present;
  output reg [STAP_W-1:0] low_joint;
  output reg [STAP_W-1:0] low_own;
  output reg [TAP_W-1:0] own_peak;
  output reg [SROW_W-1:0] pass_low_row;
  output wire [SROW_W-1:0] pass_span;

  integer lane;
  integer index;

  reg [3:0] recip_n;
  reg [POW_W-1:0] floor_max[0:LANES-1];
  reg [INV_W-1:0] inv_all[0:LANES];
  reg [SHIFT_W-1:0] shift_all[0:LANES];
  reg div_start;
  reg [15:0] div_den;
  reg [4:0] den_lead;
  wire div_over;
  wire div_busy;
  wire [INV_W-1:0] div_quo;

  // reciprocal operand: the floor with its leading one moved to bit 15, and the shift of the product
  reg [POW_W-1:0] den_source;
  reg [POW_W-1:0] den_value;
  reg [4:0] lead;

  always @(*) begin
    den_source = (recip_n == 4'd0) ? keep_noise : floor_max[recip_n[2:0]-1'b1];
    if (recip_n == 4'd0) den_source = keep_noise;
    den_value = (den_source == {POW_W{1'b0}}) ? {{(POW_W - 1) {1'b0}}, 1'b1} : den_source;
    lead = 5'd0;
    for (index = 0; index < POW_W; index = index + 1) begin
      if (den_value[index]) lead = index[4:0];
    end
  end

  wire [POW_W-1:0] den_mantissa = (lead >= 5'd15) ? den_value >> (lead - 5'd15) : den_value << (5'd15 - lead);
  wire unused_mantissa = &{1'b0, den_mantissa[POW_W-1:16], div_over, div_busy};

  npl_div #(
      .NUM_W(48),
      .DEN_W(16),
      .QUO_W(INV_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(div_start),
      .div_abort(stop),
      .div_num  (48'h0000_8000_0000),
      .div_den  (div_den),
      .div_busy (div_busy),
      .div_done (recip_done),
      .div_over (div_over),
      .div_quo  (div_quo)
  );

  assign recip_last = recip_n == LANES;

  // levels of the pass
  reg [POW_W+INV_W-1:0] peak_product_pre;
  reg [POW_W+INV_W-1:0] peak_product_sts;
  reg [Q_W-1:0] q_peak_pre;
  reg [Q_W-1:0] q_peak_sts;
  reg [J_W+7:0] joint_level;
  wire [J_W-1:0] q_peak_sum = {1'b0, q_peak_pre} + {1'b0, q_peak_sts};
  reg [Q_W+7:0] own_level;
  reg [Q_W+15:0] fallback_level;
  wire [J_W-1:0] nf_joint_level = {{(J_W - 12) {1'b0}}, cfg_nf_joint, 4'd0};
  wire [Q_W-1:0] nf_own_level = {{(Q_W - 12) {1'b0}}, cfg_nf_sts, 4'd0};
  wire [Q_W-1:0] present_level = {{(Q_W - 12) {1'b0}}, cfg_present, 4'd0};
  wire [15:0] fallback_scale;

  npl_fp_db u_fallback_db (
      .db   (cfg_fallback),
      .scale(fallback_scale)
  );

  function [Q_W-1:0] level_saturate;
    input [POW_W+INV_W-1:0] product;
    input [SHIFT_W-1:0] amount;
    reg [POW_W+INV_W-1:0] shifted;
    begin
      shifted = product >> amount;
      if (|shifted[POW_W+INV_W-1:Q_W]) level_saturate = {Q_W{1'b1}};
      else level_saturate = shifted[Q_W-1:0];
    end
  endfunction

  // rows of the pass, from the lower window start to the higher peak
  reg [SROW_W-1:0] pass_high_row;
  reg [STAP_W-1:0] low_all;
  reg [TAP_W-1:0] high_all;
  reg [STAP_W-1:0] own_peak_next;

  assign pass_span = pass_high_row - pass_low_row + 9'd4;

  always @(*) begin
    own_peak_next = {2'b00, sts_peak_tap} - {{(STAP_W - 2) {shift[1]}}, shift};
    low_all  = ($signed(low_joint) < $signed(low_own)) ? low_joint : low_own;
    high_all = (keep_peak_tap > own_peak) ? keep_peak_tap : own_peak;
    pass_low_row = low_all[STAP_W-1:3];
    pass_high_row = {2'b00, high_all[TAP_W-1:3]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_n          <= 4'd0;
      div_start        <= 1'b0;
      div_den          <= 16'd0;
      den_lead         <= 5'd0;
      inv_pre          <= {INV_W{1'b0}};
      shift_pre        <= {SHIFT_W{1'b0}};
      inv_sts          <= {(LANES * INV_W) {1'b0}};
      shift_sts        <= {(LANES * SHIFT_W) {1'b0}};
      peak_product_pre <= {(POW_W + INV_W) {1'b0}};
      peak_product_sts <= {(POW_W + INV_W) {1'b0}};
      q_peak_pre       <= {Q_W{1'b0}};
      q_peak_sts       <= {Q_W{1'b0}};
      joint_level      <= {(J_W + 8) {1'b0}};
      own_level        <= {(Q_W + 8) {1'b0}};
      fallback_level   <= {(Q_W + 16) {1'b0}};
      thr_joint        <= {J_W{1'b0}};
      thr_own          <= {Q_W{1'b0}};
      joint            <= 1'b0;
      peak_present     <= 1'b0;
      low_joint        <= {STAP_W{1'b0}};
      low_own          <= {STAP_W{1'b0}};
      own_peak         <= {TAP_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        floor_max[lane] <= {POW_W{1'b0}};
      end
      for (index = 0; index <= LANES; index = index + 1) begin
        inv_all[index]   <= {INV_W{1'b0}};
        shift_all[index] <= {SHIFT_W{1'b0}};
      end
    end else if (stop) begin
      div_start <= 1'b0;
    end else begin
      div_start <= recip_issue;

      // residue floors, one a lane
      if (floor_load) begin
        for (lane = 0; lane < LANES; lane = lane + 1) floor_max[lane] <= floor_near_flat[lane*POW_W+:POW_W];
      end

      // reciprocals of the preamble noise and the eight floors
      if (recip_clear) recip_n <= 4'd0;

      if (recip_issue) begin
        den_lead <= lead;
        div_den  <= den_mantissa[15:0];
      end

      if (recip_wait && recip_done) begin
        inv_all[recip_n]   <= div_quo;
        shift_all[recip_n] <= {1'b0, den_lead} + 6'd8;
        if (!recip_last) recip_n <= recip_n + 1'b1;
      end

      // peak levels, windows and thresholds
      if (level_load) begin
        inv_pre   <= inv_all[0];
        shift_pre <= shift_all[0];
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          inv_sts[lane*INV_W+:INV_W]       <= inv_all[lane+1];
          shift_sts[lane*SHIFT_W+:SHIFT_W] <= shift_all[lane+1];
        end
        peak_product_pre <= keep_peak * inv_all[0];
        peak_product_sts <= sts_peak * inv_all[{1'b0, sts_peak_tap[2:0]}+1'b1];
        own_peak         <= (own_peak_next[STAP_W-1]) ? {TAP_W{1'b0}} :
                            (own_peak_next >= TAPS_SIZED) ? TAP_LAST : own_peak_next[TAP_W-1:0];
      end

      if (product_load) begin
        q_peak_pre <= level_saturate(peak_product_pre, shift_pre);
        q_peak_sts <= level_saturate(peak_product_sts, shift_sts[sts_peak_tap[2:0]*SHIFT_W+:SHIFT_W]);
        low_joint  <= ({2'b00, keep_peak_tap} > {4'd0, cfg_win}) ? {2'b00, keep_peak_tap} - {4'd0, cfg_win} :
                      {STAP_W{1'b0}};
        low_own    <= ({2'b00, own_peak} > {4'd0, cfg_win}) ? {2'b00, own_peak} - {4'd0, cfg_win} : {STAP_W{1'b0}};
      end

      if (compare_load) begin
        joint_level    <= {8'd0, q_peak_sum} * {{J_W{1'b0}}, cfg_pf};
        own_level      <= {8'd0, q_peak_sts} * {{Q_W{1'b0}}, cfg_pf_sts};
        fallback_level <= {16'd0, q_peak_pre} * {{Q_W{1'b0}}, fallback_scale};
        peak_present   <= q_peak_sts >= present_level;
      end

      if (thr_load) begin
        thr_joint <= (joint_level[J_W+7:8] > nf_joint_level) ? joint_level[J_W+7:8] : nf_joint_level;
        thr_own   <= (own_level[Q_W+7:8] > nf_own_level) ? own_level[Q_W+7:8] : nf_own_level;
        joint     <= keep_vld && q_peak_sts >= fallback_level[Q_W+15:16];
      end
    end
  end

  // The low bits of the levels are fractions, and the upper bits of the others are zero by construction.
  wire unused_bits = &{1'b0, joint_level[7:0], own_level[7:0], fallback_level[15:0], low_all[2:0], high_all[2:0]};

endmodule
