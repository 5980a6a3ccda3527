module npl_fp_joint_pick #(
    parameter CIR_TAPS = 1016,
    parameter Q_W = 30,
    parameter SROW_W = 9
) (
    joint,
    edge_joint,
    edge_own,
    cap_joint_row,
    cap_own_row,
    first_slot,
    own_slot,
    cap_sum_flat,
    cap_q_flat,
    cap_qp_flat,
    cap_own_q_flat,
    cfg_present,
    pick_joint,
    pick_own,
    pick_present,
    present_taps,
    joint_tap_pick,
    own_tap_pick
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam STAP_W = NPL_TAP_W + 2;
  localparam J_W = Q_W + 1;
  localparam CAP = 3 * LANES;
  localparam [STAP_W-1:0] TAPS_SIZED = CIR_TAPS[STAP_W-1:0];

  input wire joint;
  input wire [2:0] edge_joint;
  input wire [2:0] edge_own;
  input wire signed [SROW_W-1:0] cap_joint_row;
  input wire signed [SROW_W-1:0] cap_own_row;
  input wire [4:0] first_slot;
  input wire [4:0] own_slot;
  input wire [CAP*J_W-1:0] cap_sum_flat;
  input wire [CAP*Q_W-1:0] cap_q_flat;
  input wire [CAP*Q_W-1:0] cap_qp_flat;
  input wire [CAP*Q_W-1:0] cap_own_q_flat;
  input wire [7:0] cfg_present;
  output reg [4:0] pick_joint;
  output reg [4:0] pick_own;
  output reg [4:0] pick_present;
  output reg present_taps;
  output wire [STAP_W-1:0] joint_tap_pick;
  output wire [STAP_W-1:0] own_tap_pick;

  integer index;

  wire [J_W-1:0] cap_sum[0:CAP-1];
  wire [Q_W-1:0] cap_q[0:CAP-1];
  wire [Q_W-1:0] cap_qp[0:CAP-1];
  wire [Q_W-1:0] cap_own_q[0:CAP-1];

  genvar slot;
  generate
    for (slot = 0; slot < CAP; slot = slot + 1) begin : g_cap
      assign cap_sum[slot] = cap_sum_flat[slot*J_W+:J_W];
      assign cap_q[slot] = cap_q_flat[slot*Q_W+:Q_W];
      assign cap_qp[slot] = cap_qp_flat[slot*Q_W+:Q_W];
      assign cap_own_q[slot] = cap_own_q_flat[slot*Q_W+:Q_W];
    end
  endgenerate

  // anchor steps on the latched rows, edge at slot 8 + lane
  reg [STAP_W-1:0] slot_tap;
  wire [STAP_W-1:0] joint_base = {cap_joint_row, 3'd0};
  wire [STAP_W-1:0] own_base = {cap_own_row, 3'd0};
  assign joint_tap_pick = joint_base + {7'd0, first_slot};
  assign own_tap_pick = own_base + {7'd0, own_slot};

  reg [4:0] anchor_slot;

  always @(*) begin
    pick_joint = {2'b01, edge_joint};
    for (index = 1; index <= 2; index = index + 1) begin
      anchor_slot = {2'b01, edge_joint} + index[4:0];
      slot_tap = joint_base + {7'd0, anchor_slot};
      if (joint && slot_tap < TAPS_SIZED && cap_sum[anchor_slot] > cap_sum[pick_joint]) pick_joint = anchor_slot;
    end
    pick_own = {2'b01, edge_own};
    for (index = 1; index <= 2; index = index + 1) begin
      anchor_slot = {2'b01, edge_own} + index[4:0];
      slot_tap = own_base + {7'd0, anchor_slot};
      if (slot_tap < TAPS_SIZED && cap_own_q[anchor_slot] > cap_own_q[pick_own]) pick_own = anchor_slot;
    end
  end

  // presence at the first path and its neighbours, the lower tap on a tie
  reg present_any;
  reg [4:0] near_slot;
  reg [STAP_W-1:0] near_slot_tap;
  wire [Q_W-1:0] present_level = {{(Q_W - 12) {1'b0}}, cfg_present, 4'd0};

  always @(*) begin
    pick_present = first_slot;
    present_any  = 1'b0;
    present_taps = 1'b0;
    for (index = 0; index < 3; index = index + 1) begin
      near_slot = first_slot + index[4:0] - 5'd1;
      near_slot_tap = joint_base + {7'd0, near_slot};
      if (!near_slot_tap[STAP_W-1] && near_slot_tap < TAPS_SIZED) begin
        if (!present_any || cap_q[near_slot] > cap_q[pick_present]) begin
          pick_present = near_slot;
          present_any  = 1'b1;
        end
        if (cap_q[near_slot] >= present_level || {1'b0, cap_qp[near_slot][Q_W-1:1]} >= present_level) begin
          present_taps = 1'b1;
        end
      end
    end
  end

endmodule
