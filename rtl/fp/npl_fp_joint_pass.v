module npl_fp_joint_pass #(
    parameter CW = 16,
    parameter Q_W = 30,
    parameter SROW_W = 9,
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    stop,
    start,
    push,
    in_bank,
    in_row,
    in_tap,
    in_pair,
    in_raw,
    in_carry,
    first_row,
    shift,
    joint,
    keep_tap,
    keep_peak_tap,
    own_peak,
    low_joint,
    low_own,
    thr_joint,
    thr_own,
    pending,
    ref_raw,
    edge_joint,
    edge_own,
    cap_joint_row,
    cap_own_row,
    cap_sum_flat,
    cap_q_flat,
    cap_qp_flat,
    cap_pre_flat,
    cap_sts_flat,
    cap_own_q_flat,
    cap_own_sts_flat
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam WORD_W = 2 * CW;
  localparam TAP_W = NPL_TAP_W;
  localparam STAP_W = TAP_W + 2;
  localparam J_W = Q_W + 1;
  localparam CAP = 3 * LANES;
  localparam [STAP_W-1:0] TAPS_SIZED = CIR_TAPS[STAP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire start;
  input wire push;
  input wire in_bank;
  input wire signed [SROW_W-1:0] in_row;
  input wire [LANES*Q_W-1:0] in_tap;
  input wire [LANES*Q_W-1:0] in_pair;
  input wire [LANES*WORD_W-1:0] in_raw;
  input wire [Q_W-1:0] in_carry;
  input wire signed [SROW_W-1:0] first_row;
  input wire signed [1:0] shift;
  input wire joint;
  input wire [TAP_W-1:0] keep_tap;
  input wire [TAP_W-1:0] keep_peak_tap;
  input wire [TAP_W-1:0] own_peak;
  input wire [STAP_W-1:0] low_joint;
  input wire [STAP_W-1:0] low_own;
  input wire [J_W-1:0] thr_joint;
  input wire [Q_W-1:0] thr_own;
  output wire pending;
  output reg [WORD_W-1:0] ref_raw;
  output reg [2:0] edge_joint;
  output reg [2:0] edge_own;
  output reg signed [SROW_W-1:0] cap_joint_row;
  output reg signed [SROW_W-1:0] cap_own_row;
  output wire [CAP*J_W-1:0] cap_sum_flat;
  output wire [CAP*Q_W-1:0] cap_q_flat;
  output wire [CAP*Q_W-1:0] cap_qp_flat;
  output wire [CAP*WORD_W-1:0] cap_pre_flat;
  output wire [CAP*WORD_W-1:0] cap_sts_flat;
  output wire [CAP*Q_W-1:0] cap_own_q_flat;
  output wire [CAP*WORD_W-1:0] cap_own_sts_flat;

  integer lane;
  integer index;

  // row registers of the pass: two preamble rows and three STS rows, normalized and raw
  reg [Q_W-1:0] pre_q[0:2*LANES-1];
  reg [Q_W-1:0] pre_qp[0:2*LANES-1];
  reg [WORD_W-1:0] pre_raw[0:2*LANES-1];
  reg [Q_W-1:0] sts_q[0:3*LANES-1];
  reg [Q_W-1:0] sts_qp[0:3*LANES-1];
  reg [WORD_W-1:0] sts_raw[0:3*LANES-1];
  reg proc_go;
  reg signed [SROW_W-1:0] proc_row;

  always @(posedge clk) begin
    if (push && in_bank == NPL_BANK_PRE) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        pre_q[lane]         <= pre_q[LANES+lane];
        pre_qp[lane]        <= pre_qp[LANES+lane];
        pre_raw[lane]       <= pre_raw[LANES+lane];
        pre_q[LANES+lane]   <= in_tap[lane*Q_W+:Q_W];
        pre_qp[LANES+lane]  <= in_pair[lane*Q_W+:Q_W];
        pre_raw[LANES+lane] <= in_raw[lane*WORD_W+:WORD_W];
      end
      pre_qp[LANES-1] <= in_carry;
    end
    if (push && in_bank == NPL_BANK_STS) begin
      for (lane = 0; lane < 2 * LANES; lane = lane + 1) begin
        sts_q[lane]   <= sts_q[LANES+lane];
        sts_qp[lane]  <= sts_qp[LANES+lane];
        sts_raw[lane] <= sts_raw[LANES+lane];
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        sts_q[2*LANES+lane]   <= in_tap[lane*Q_W+:Q_W];
        sts_qp[2*LANES+lane]  <= in_pair[lane*Q_W+:Q_W];
        sts_raw[2*LANES+lane] <= in_raw[lane*WORD_W+:WORD_W];
      end
      sts_qp[2*LANES-1] <= in_carry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) proc_go <= 1'b0;
    else proc_go <= push && in_bank == NPL_BANK_PRE && in_row > first_row;
  end

  always @(posedge clk) begin
    if (push && in_bank == NPL_BANK_PRE) proc_row <= in_row - 1'b1;
  end

  // joint and STS statistics of the processed row, the STS bank moved by the shift
  reg [Q_W-1:0] own_q[0:LANES-1];
  reg [Q_W-1:0] own_qp[0:LANES-1];
  reg [WORD_W-1:0] own_raw[0:LANES-1];
  reg [J_W-1:0] sum_q[0:LANES-1];
  reg [J_W-1:0] sum_qp[0:LANES-1];
  reg [LANES-1:0] hit_joint;
  reg [LANES-1:0] hit_own;
  reg [STAP_W-1:0] proc_tap;
  wire [J_W:0] thr_joint_pair = {thr_joint, 1'b0};
  wire [Q_W:0] thr_own_pair = {thr_own, 1'b0};

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      case (shift)
        -2'sd1: begin
          own_q[lane]   = sts_q[LANES+lane-1];
          own_qp[lane]  = sts_qp[LANES+lane-1];
          own_raw[lane] = sts_raw[LANES+lane-1];
        end
        2'sd1: begin
          own_q[lane]   = sts_q[LANES+lane+1];
          own_qp[lane]  = sts_qp[LANES+lane+1];
          own_raw[lane] = sts_raw[LANES+lane+1];
        end
        default: begin
          own_q[lane]   = sts_q[LANES+lane];
          own_qp[lane]  = sts_qp[LANES+lane];
          own_raw[lane] = sts_raw[LANES+lane];
        end
      endcase
      sum_q[lane] = {1'b0, pre_q[lane]} + {1'b0, own_q[lane]};
      sum_qp[lane] = {1'b0, pre_qp[lane]} + {1'b0, own_qp[lane]};
      proc_tap = {proc_row, lane[2:0]};
      if (joint) begin
        hit_joint[lane] = (proc_tap == {2'b00, keep_peak_tap}) ||
            ($signed(proc_tap) >= $signed(low_joint) && $signed(proc_tap) <= $signed({2'b00, keep_peak_tap}) &&
             (sum_q[lane] > thr_joint || {1'b0, sum_qp[lane]} > thr_joint_pair));
      end else begin
        hit_joint[lane] = proc_tap == {2'b00, keep_tap};
      end
      hit_own[lane] = (proc_tap == {2'b00, own_peak}) ||
          ($signed(proc_tap) >= $signed(low_own) && $signed(proc_tap) <= $signed({2'b00, own_peak}) &&
           (own_q[lane] > thr_own || {1'b0, own_qp[lane]} > thr_own_pair));
    end
  end

  // history of the last three processed rows
  reg hist_go;
  reg signed [SROW_W-1:0] hist_row;
  reg [J_W-1:0] hist_sum[0:CAP-1];
  reg [Q_W-1:0] hist_q[0:CAP-1];
  reg [Q_W-1:0] hist_qp[0:CAP-1];
  reg [WORD_W-1:0] hist_pre[0:CAP-1];
  reg [WORD_W-1:0] hist_sts[0:CAP-1];
  reg [LANES-1:0] hist_hit_joint;
  reg [LANES-1:0] hist_hit_own;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hist_go <= 1'b0;
    else hist_go <= proc_go && !stop;
  end

  always @(posedge clk) begin
    if (proc_go) begin
      hist_row       <= proc_row;
      hist_hit_joint <= hit_joint;
      hist_hit_own   <= hit_own;
      for (index = 0; index < 2 * LANES; index = index + 1) begin
        hist_sum[index] <= hist_sum[index+LANES];
        hist_q[index]   <= hist_q[index+LANES];
        hist_qp[index]  <= hist_qp[index+LANES];
        hist_pre[index] <= hist_pre[index+LANES];
        hist_sts[index] <= hist_sts[index+LANES];
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        hist_sum[2*LANES+lane] <= sum_q[lane];
        hist_q[2*LANES+lane]   <= own_q[lane];
        hist_qp[2*LANES+lane]  <= own_qp[lane];
        hist_pre[2*LANES+lane] <= pre_raw[lane];
        hist_sts[2*LANES+lane] <= own_raw[lane];
      end
    end
  end

  // first hit of each search in tap order
  reg [2:0] first_joint_lane;
  reg [2:0] first_own_lane;

  always @(*) begin
    first_joint_lane = 3'd0;
    first_own_lane   = 3'd0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (hist_hit_joint[lane]) first_joint_lane = lane[2:0];
      if (hist_hit_own[lane]) first_own_lane = lane[2:0];
    end
  end

  // the rows around each edge are latched once the row after the edge is in the history
  reg found_joint;
  reg found_own;
  reg wait_joint;
  reg wait_own;
  reg [J_W-1:0] cap_sum[0:CAP-1];
  reg [Q_W-1:0] cap_q[0:CAP-1];
  reg [Q_W-1:0] cap_qp[0:CAP-1];
  reg [WORD_W-1:0] cap_pre[0:CAP-1];
  reg [WORD_W-1:0] cap_sts[0:CAP-1];
  reg [Q_W-1:0] cap_own_q[0:CAP-1];
  reg [WORD_W-1:0] cap_own_sts[0:CAP-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_joint <= 1'b0;
      found_own   <= 1'b0;
      wait_joint  <= 1'b0;
      wait_own    <= 1'b0;
    end else if (stop || start) begin
      found_joint <= 1'b0;
      found_own   <= 1'b0;
      wait_joint  <= 1'b0;
      wait_own    <= 1'b0;
    end else if (hist_go) begin
      if (wait_joint) wait_joint <= 1'b0;
      if (wait_own) wait_own <= 1'b0;
      if (!found_joint && |hist_hit_joint) begin
        found_joint <= 1'b1;
        wait_joint  <= 1'b1;
      end
      if (!found_own && |hist_hit_own) begin
        found_own <= 1'b1;
        wait_own  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hist_go && !found_joint && |hist_hit_joint) begin
      edge_joint    <= first_joint_lane;
      cap_joint_row <= hist_row - 1'b1;
    end
    if (hist_go && !found_own && |hist_hit_own) begin
      edge_own    <= first_own_lane;
      cap_own_row <= hist_row - 1'b1;
    end
    if (hist_go && wait_joint) begin
      for (index = 0; index < CAP; index = index + 1) begin
        cap_sum[index] <= hist_sum[index];
        cap_q[index]   <= hist_q[index];
        cap_qp[index]  <= hist_qp[index];
        cap_pre[index] <= hist_pre[index];
        cap_sts[index] <= hist_sts[index];
      end
    end
    if (hist_go && wait_own) begin
      for (index = 0; index < CAP; index = index + 1) begin
        cap_own_q[index]   <= hist_q[index];
        cap_own_sts[index] <= hist_sts[index];
      end
    end
  end

  // strongest preamble tap on the path of the STS peak and its two neighbours
  function [WORD_W:0] raw_power;
    input [WORD_W-1:0] raw;
    reg signed [WORD_W:0] square_i;
    reg signed [WORD_W:0] square_q;
    begin
      square_i  = $signed(raw[0+:CW]) * $signed(raw[0+:CW]);
      square_q  = $signed(raw[CW+:CW]) * $signed(raw[CW+:CW]);
      raw_power = square_i + square_q;
    end
  endfunction

  reg [WORD_W:0] ref_power;
  reg [WORD_W:0] best_power;
  reg [WORD_W-1:0] best_raw;
  reg [WORD_W:0] near_power;
  reg [STAP_W-1:0] near_tap;
  integer step;

  // The banks can sit up to half a chip apart after the shift is rounded, so the path of the
  // STS peak can fall on the next preamble tap, the way presence allows for it in the STS bank.
  always @(*) begin
    best_power = ref_power;
    best_raw   = ref_raw;
    for (step = 0; step < 3; step = step + 1) begin
      near_tap   = {2'b00, own_peak} + step[STAP_W-1:0] - 1'b1;
      near_power = raw_power(pre_raw[{1'b0, near_tap[2:0]}]);
      if (proc_go && near_tap < TAPS_SIZED && proc_row == $signed({1'b0, near_tap[TAP_W:3]}) &&
          near_power > best_power) begin
        best_power = near_power;
        best_raw   = pre_raw[{1'b0, near_tap[2:0]}];
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      ref_power <= {(WORD_W + 1) {1'b0}};
      ref_raw   <= {WORD_W{1'b0}};
    end else begin
      ref_power <= best_power;
      ref_raw   <= best_raw;
    end
  end

  assign pending = proc_go || hist_go || wait_joint || wait_own;

  genvar slot;
  generate
    for (slot = 0; slot < CAP; slot = slot + 1) begin : g_cap
      assign cap_sum_flat[slot*J_W+:J_W] = cap_sum[slot];
      assign cap_q_flat[slot*Q_W+:Q_W] = cap_q[slot];
      assign cap_qp_flat[slot*Q_W+:Q_W] = cap_qp[slot];
      assign cap_pre_flat[slot*WORD_W+:WORD_W] = cap_pre[slot];
      assign cap_sts_flat[slot*WORD_W+:WORD_W] = cap_sts[slot];
      assign cap_own_q_flat[slot*Q_W+:Q_W] = cap_own_q[slot];
      assign cap_own_sts_flat[slot*WORD_W+:WORD_W] = cap_own_sts[slot];
    end
  endgenerate

endmodule
