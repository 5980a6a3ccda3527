module npl_fp_norm #(
    parameter CW = 16,
    parameter Q_W = 30,
    parameter INV_W = 17,
    parameter SHIFT_W = 6
) (
    clk,
    rst_n,
    flush,
    in_vld,
    in_bank,
    in_zero,
    in_data,
    inv_pre,
    shift_pre,
    inv_sts,
    shift_sts,
    pw_vld,
    pw_bank,
    pw_pow,
    pw_raw,
    q_vld,
    q_bank,
    q_tap,
    q_pair,
    q_raw,
    q_carry
);

  localparam LANES = 8;
  localparam WORD_W = 2 * CW;
  localparam POW_W = 2 * CW;
  localparam PAIR_W = POW_W + 2;
  localparam PROD_W = PAIR_W + INV_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_vld;
  input wire in_bank;
  input wire in_zero;
  input wire [LANES*WORD_W-1:0] in_data;
  input wire [INV_W-1:0] inv_pre;
  input wire [SHIFT_W-1:0] shift_pre;
  input wire [LANES*INV_W-1:0] inv_sts;
  input wire [LANES*SHIFT_W-1:0] shift_sts;
  output reg pw_vld;
  output reg pw_bank;
  output reg [LANES*POW_W-1:0] pw_pow;
  output reg [LANES*WORD_W-1:0] pw_raw;
  output reg q_vld;
  output reg q_bank;
  output reg [LANES*Q_W-1:0] q_tap;
  output reg [LANES*Q_W-1:0] q_pair;
  output reg [LANES*WORD_W-1:0] q_raw;
  output reg [Q_W-1:0] q_carry;

  integer lane;

  function [POW_W-1:0] tap_power;
    input [WORD_W-1:0] tap;
    reg signed [POW_W-1:0] square_i;
    reg signed [POW_W-1:0] square_q;
    begin
      square_i  = $signed(tap[0+:CW]) * $signed(tap[0+:CW]);
      square_q  = $signed(tap[CW+:CW]) * $signed(tap[CW+:CW]);
      tap_power = square_i + square_q;
    end
  endfunction

  function [PAIR_W-1:0] pair_power;
    input [WORD_W-1:0] first;
    input [WORD_W-1:0] second;
    reg signed [CW:0] sum_i;
    reg signed [CW:0] sum_q;
    reg signed [PAIR_W-1:0] square_i;
    reg signed [PAIR_W-1:0] square_q;
    begin
      sum_i = $signed({first[CW-1], first[0+:CW]}) + $signed({second[CW-1], second[0+:CW]});
      sum_q = $signed({first[WORD_W-1], first[CW+:CW]}) + $signed({second[WORD_W-1], second[CW+:CW]});
      square_i = sum_i * sum_i;
      square_q = sum_q * sum_q;
      pair_power = square_i + square_q;
    end
  endfunction

  function [Q_W-1:0] saturate;
    input [PROD_W-1:0] product;
    input [SHIFT_W-1:0] amount;
    reg [PROD_W-1:0] shifted;
    begin
      shifted = product >> amount;
      if (|shifted[PROD_W-1:Q_W]) saturate = {Q_W{1'b1}};
      else saturate = shifted[Q_W-1:0];
    end
  endfunction

  // input register
  reg a0_vld;
  reg a0_bank;
  reg [LANES*WORD_W-1:0] a0_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a0_vld <= 1'b0;
    else a0_vld <= in_vld && !flush;
  end

  always @(posedge clk) begin
    a0_bank <= in_bank;
    a0_data <= in_zero ? {(LANES * WORD_W) {1'b0}} : in_data;
  end

  // tap and pair powers
  // The pair of lane 7 needs lane 0 of the next row of the same bank, so it is formed with that row as the
  // carry and belongs to the row before.
  reg [WORD_W-1:0] last_tap[0:1];
  reg [PAIR_W-1:0] a1_pair[0:LANES-1];
  reg [PAIR_W-1:0] a1_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pw_vld <= 1'b0;
    else pw_vld <= a0_vld && !flush;
  end

  always @(posedge clk) begin
    pw_bank <= a0_bank;
    pw_raw  <= a0_data;
    if (a0_vld) last_tap[a0_bank] <= a0_data[(LANES-1)*WORD_W+:WORD_W];
    a1_carry <= pair_power(last_tap[a0_bank], a0_data[0+:WORD_W]);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pw_pow[lane*POW_W+:POW_W] <= tap_power(a0_data[lane*WORD_W+:WORD_W]);
    end
    for (lane = 0; lane < LANES - 1; lane = lane + 1) begin
      a1_pair[lane] <= pair_power(a0_data[lane*WORD_W+:WORD_W], a0_data[(lane+1)*WORD_W+:WORD_W]);
    end
    a1_pair[LANES-1] <= {PAIR_W{1'b0}};
  end

  // products with the reciprocal of each tap's floor
  reg a2_vld;
  reg a2_bank;
  reg [LANES*WORD_W-1:0] a2_raw;
  reg [PROD_W-1:0] a2_tap[0:LANES-1];
  reg [PROD_W-1:0] a2_pair[0:LANES-1];
  reg [PROD_W-1:0] a2_carry;
  reg [SHIFT_W-1:0] a2_shift[0:LANES-1];

  function [INV_W-1:0] lane_inverse;
    input bank;
    input integer index;
    begin
      lane_inverse = bank ? inv_sts[index*INV_W+:INV_W] : inv_pre;
    end
  endfunction

  function [SHIFT_W-1:0] lane_shift;
    input bank;
    input integer index;
    begin
      lane_shift = bank ? shift_sts[index*SHIFT_W+:SHIFT_W] : shift_pre;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a2_vld <= 1'b0;
    else a2_vld <= pw_vld && !flush;
  end

  always @(posedge clk) begin
    a2_bank  <= pw_bank;
    a2_raw   <= pw_raw;
    a2_carry <= a1_carry * lane_inverse(pw_bank, LANES - 1);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      a2_tap[lane]   <= {2'd0, pw_pow[lane*POW_W+:POW_W]} * lane_inverse(pw_bank, lane);
      a2_pair[lane]  <= a1_pair[lane] * lane_inverse(pw_bank, lane);
      a2_shift[lane] <= lane_shift(pw_bank, lane);
    end
  end

  // normalized values, 8 fractional bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) q_vld <= 1'b0;
    else q_vld <= a2_vld && !flush;
  end

  always @(posedge clk) begin
    q_bank  <= a2_bank;
    q_raw   <= a2_raw;
    q_carry <= saturate(a2_carry, a2_shift[LANES-1]);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      q_tap[lane*Q_W+:Q_W]  <= saturate(a2_tap[lane], a2_shift[lane]);
      q_pair[lane*Q_W+:Q_W] <= saturate(a2_pair[lane], a2_shift[lane]);
    end
  end

endmodule
