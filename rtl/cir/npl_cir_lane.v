module npl_cir_lane #(
    parameter MF_W  = 18,
    parameter CW    = 16,
    parameter EXP_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             search_s3,
    input  wire             two_seg_s3,
    input  wire             first_s3,
    input  wire             shift_s3,
    input  wire [EXP_W-1:0] exp_s3,
    input  wire [      3:0] leak,
    input  wire [      4:0] prod_shift,
    input  wire [ MF_W-1:0] mf_i_s3,
    input  wire [ MF_W-1:0] mf_q_s3,
    input  wire [   CW-1:0] y0_i_s3,
    input  wire [   CW-1:0] y0_q_s3,
    input  wire [   CW-1:0] y1_i_s3,
    input  wire [   CW-1:0] y1_q_s3,
    input  wire [   CW-1:0] old_i_s3,
    input  wire [   CW-1:0] old_q_s3,
    input  wire [   CW-1:0] prev_i_s3,
    input  wire [   CW-1:0] prev_q_s3,
    output reg  [   CW-1:0] res_i_s6,
    output reg  [   CW-1:0] res_q_s6,
    output reg  [   CW-1:0] seg_i_s6,
    output reg  [   CW-1:0] seg_q_s6,
    output reg              half_s4,
    output reg              acc_sat_s4,
    output reg              d_sat_s6
);

  localparam PROD_W = 2 * CW;
  localparam SUM_W = PROD_W + 2;
  localparam ACC_W = MF_W + 1;
  localparam SCALED_W = 24;
  localparam WIDE_W = SCALED_W + 2;
  localparam [CW-1:0] HALF = 1 << (CW - 2);
  localparam signed [WIDE_W-1:0] CW_MAX = (1 <<< (CW - 1)) - 1;
  localparam signed [WIDE_W-1:0] CW_MIN = -(1 <<< (CW - 1));
  localparam signed [SUM_W-1:0] SCALED_MAX = (1 <<< (SCALED_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SCALED_MIN = -(1 <<< (SCALED_W - 1));

  function [CW-1:0] sat_cw;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > CW_MAX) sat_cw = {1'b0, {(CW - 1) {1'b1}}};
      else if (value < CW_MIN) sat_cw = {1'b1, {(CW - 1) {1'b0}}};
      else sat_cw = value[CW-1:0];
    end
  endfunction

  function sat_hit;
    input signed [WIDE_W-1:0] value;
    begin
      sat_hit = (value > CW_MAX) || (value < CW_MIN);
    end
  endfunction

  function [SCALED_W-1:0] sat_scaled;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SCALED_MAX) sat_scaled = {1'b0, {(SCALED_W - 1) {1'b1}}};
      else if (value < SCALED_MIN) sat_scaled = {1'b1, {(SCALED_W - 1) {1'b0}}};
      else sat_scaled = value[SCALED_W-1:0];
    end
  endfunction

  function is_half;
    input [CW-1:0] value;
    begin
      is_half = value[CW-1] ? ((~value + 1'b1) >= HALF) : (value >= HALF);
    end
  endfunction

  // accumulate add
  wire signed [    CW-1:0] old_i = first_s3 ? {CW{1'b0}} : old_i_s3;
  wire signed [    CW-1:0] old_q = first_s3 ? {CW{1'b0}} : old_q_s3;
  wire signed [    CW-1:0] prev_i = first_s3 ? {CW{1'b0}} : prev_i_s3;
  wire signed [    CW-1:0] prev_q = first_s3 ? {CW{1'b0}} : prev_q_s3;
  wire signed [ ACC_W-1:0] old_i_ext = {{(ACC_W - CW) {old_i[CW-1]}}, old_i};
  wire signed [ ACC_W-1:0] old_q_ext = {{(ACC_W - CW) {old_q[CW-1]}}, old_q};
  wire signed [ ACC_W-1:0] mf_i_ext = {{(ACC_W - MF_W) {mf_i_s3[MF_W-1]}}, mf_i_s3};
  wire signed [ ACC_W-1:0] mf_q_ext = {{(ACC_W - MF_W) {mf_q_s3[MF_W-1]}}, mf_q_s3};
  wire signed [ ACC_W-1:0] sum_i = (old_i_ext >>> shift_s3) + (mf_i_ext >>> exp_s3);
  wire signed [ ACC_W-1:0] sum_q = (old_q_ext >>> shift_s3) + (mf_q_ext >>> exp_s3);
  wire signed [WIDE_W-1:0] sum_i_wide = {{(WIDE_W - ACC_W) {sum_i[ACC_W-1]}}, sum_i};
  wire signed [WIDE_W-1:0] sum_q_wide = {{(WIDE_W - ACC_W) {sum_q[ACC_W-1]}}, sum_q};
  wire        [    CW-1:0] acc_i = sat_cw(sum_i_wide);
  wire        [    CW-1:0] acc_q = sat_cw(sum_q_wide);

  // differential products
  wire signed [    CW-1:0] y0_i = y0_i_s3;
  wire signed [    CW-1:0] y0_q = y0_q_s3;
  wire signed [    CW-1:0] y1_i = y1_i_s3;
  wire signed [    CW-1:0] y1_q = y1_q_s3;

  reg signed  [PROD_W-1:0] p_ac_s4;
  reg signed  [PROD_W-1:0] p_bd_s4;
  reg signed  [PROD_W-1:0] p_bc_s4;
  reg signed  [PROD_W-1:0] p_ad_s4;
  reg signed  [PROD_W-1:0] q_ac_s4;
  reg signed  [PROD_W-1:0] q_bd_s4;
  reg signed  [PROD_W-1:0] q_bc_s4;
  reg signed  [PROD_W-1:0] q_ad_s4;
  reg         [    CW-1:0] acc_i_s4;
  reg         [    CW-1:0] acc_q_s4;
  reg         [    CW-1:0] d_i_s4;
  reg         [    CW-1:0] d_q_s4;
  reg         [    CW-1:0] seg_i_s4;
  reg         [    CW-1:0] seg_q_s4;
  reg                      search_s4;
  reg                      two_seg_s4;

  always @(posedge clk) begin
    p_ac_s4    <= y0_i * prev_i;
    p_bd_s4    <= y0_q * prev_q;
    p_bc_s4    <= y0_q * prev_i;
    p_ad_s4    <= y0_i * prev_q;
    q_ac_s4    <= y1_i * y0_i;
    q_bd_s4    <= y1_q * y0_q;
    q_bc_s4    <= y1_q * y0_i;
    q_ad_s4    <= y1_i * y0_q;
    acc_i_s4   <= acc_i;
    acc_q_s4   <= acc_q;
    d_i_s4     <= old_i;
    d_q_s4     <= old_q;
    seg_i_s4   <= two_seg_s3 ? y1_i : y0_i;
    seg_q_s4   <= two_seg_s3 ? y1_q : y0_q;
    search_s4  <= search_s3;
    two_seg_s4 <= two_seg_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_s4    <= 1'b0;
      acc_sat_s4 <= 1'b0;
    end else begin
      half_s4    <= !search_s3 && (is_half(acc_i) || is_half(acc_q));
      acc_sat_s4 <= !search_s3 && (sat_hit(sum_i_wide) || sat_hit(sum_q_wide));
    end
  end

  // product sum and scaling
  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  wire signed [   SUM_W-1:0] re_first = widen(p_ac_s4) + widen(p_bd_s4);
  wire signed [   SUM_W-1:0] im_first = widen(p_bc_s4) - widen(p_ad_s4);
  wire signed [   SUM_W-1:0] re_second = widen(q_ac_s4) + widen(q_bd_s4);
  wire signed [   SUM_W-1:0] im_second = widen(q_bc_s4) - widen(q_ad_s4);
  wire signed [   SUM_W-1:0] re_sum = two_seg_s4 ? re_first + re_second : re_first;
  wire signed [   SUM_W-1:0] im_sum = two_seg_s4 ? im_first + im_second : im_first;

  reg         [SCALED_W-1:0] mid_i_s5;
  reg         [SCALED_W-1:0] mid_q_s5;
  reg         [      CW-1:0] d_i_s5;
  reg         [      CW-1:0] d_q_s5;
  reg         [      CW-1:0] seg_i_s5;
  reg         [      CW-1:0] seg_q_s5;
  reg                        search_s5;

  always @(posedge clk) begin
    mid_i_s5 <= search_s4 ? sat_scaled(
        re_sum >>> prod_shift
    ) : {{(SCALED_W - CW) {acc_i_s4[CW-1]}}, acc_i_s4};
    mid_q_s5 <= search_s4 ? sat_scaled(
        im_sum >>> prod_shift
    ) : {{(SCALED_W - CW) {acc_q_s4[CW-1]}}, acc_q_s4};
    d_i_s5 <= d_i_s4;
    d_q_s5 <= d_q_s4;
    seg_i_s5 <= seg_i_s4;
    seg_q_s5 <= seg_q_s4;
    search_s5 <= search_s4;
  end

  // leaky sum
  wire signed [WIDE_W-1:0] d_i_wide = {{(WIDE_W - CW) {d_i_s5[CW-1]}}, d_i_s5};
  wire signed [WIDE_W-1:0] d_q_wide = {{(WIDE_W - CW) {d_q_s5[CW-1]}}, d_q_s5};
  wire signed [WIDE_W-1:0] mid_i_wide = {{(WIDE_W - SCALED_W) {mid_i_s5[SCALED_W-1]}}, mid_i_s5};
  wire signed [WIDE_W-1:0] mid_q_wide = {{(WIDE_W - SCALED_W) {mid_q_s5[SCALED_W-1]}}, mid_q_s5};
  wire signed [WIDE_W-1:0] leak_i = d_i_wide - (d_i_wide >>> leak) + mid_i_wide;
  wire signed [WIDE_W-1:0] leak_q = d_q_wide - (d_q_wide >>> leak) + mid_q_wide;

  always @(posedge clk) begin
    res_i_s6 <= search_s5 ? sat_cw(leak_i) : mid_i_s5[CW-1:0];
    res_q_s6 <= search_s5 ? sat_cw(leak_q) : mid_q_s5[CW-1:0];
    seg_i_s6 <= seg_i_s5;
    seg_q_s6 <= seg_q_s5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_sat_s6 <= 1'b0;
    else d_sat_s6 <= search_s5 && (sat_hit(leak_i) || sat_hit(leak_q));
  end

endmodule
