module npl_acq_mf_lane #(
    parameter LANE = 0,
    parameter TAPS = 1016
) (
    clk,
    line_i,
    line_q,
    spacing,
    k31,
    long_code,
    coef,
    full_i,
    full_q,
    seg0_i,
    seg0_q,
    seg1_i,
    seg1_q,
    quart_i,
    quart_q
);

  `include "npl_defs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire [TAPS*NPL_TRK_W-1:0] line_i;
  input wire [TAPS*NPL_TRK_W-1:0] line_q;
  input wire [1:0] spacing;
  input wire k31;
  input wire long_code;
  input wire [NPL_CODE_MAX*NPL_TERN_W-1:0] coef;
  output reg [NPL_MF_W-1:0] full_i;
  output reg [NPL_MF_W-1:0] full_q;
  output reg [NPL_MF_W-1:0] seg0_i;
  output reg [NPL_MF_W-1:0] seg0_q;
  output reg [NPL_MF_W-1:0] seg1_i;
  output reg [NPL_MF_W-1:0] seg1_q;
  output reg [4*NPL_ACQ_QSUM_W-1:0] quart_i;
  output reg [4*NPL_ACQ_QSUM_W-1:0] quart_q;

  localparam SW = NPL_TRK_W;
  localparam NTAP = NPL_CODE_MAX;
  localparam PW = SW + 1;
  localparam GW = PW + 3;
  localparam QW = GW + 2;
  localparam HW = QW + 1;

  localparam [1:0] SP4 = 2'd0;
  localparam [1:0] SP8 = 2'd1;
  localparam [1:0] SP16 = 2'd2;

  // tap select and ternary product
  wire [128*PW-1:0] prod_i;
  wire [128*PW-1:0] prod_q;

  genvar m;
  generate
    for (m = 0; m < 128; m = m + 1) begin : g_tap
      localparam I4 = 7 - LANE + m * 4;
      localparam I8 = 7 - LANE + m * 8;
      localparam I16 = 7 - LANE + m * 16;
      localparam I32 = 7 - LANE + m * 32;
      wire [SW-1:0] x4_i;
      wire [SW-1:0] x4_q;
      wire [SW-1:0] x8_i;
      wire [SW-1:0] x8_q;
      wire [SW-1:0] x16_i;
      wire [SW-1:0] x16_q;
      wire [SW-1:0] x32_i;
      wire [SW-1:0] x32_q;
      reg [SW-1:0] x_i;
      reg [SW-1:0] x_q;
      wire [1:0] c;

      if (m < NTAP && I4 < TAPS) begin : g_s4
        assign x4_i = line_i[I4*SW+:SW];
        assign x4_q = line_q[I4*SW+:SW];
      end else begin : g_z4
        assign x4_i = {SW{1'b0}};
        assign x4_q = {SW{1'b0}};
      end
      if (m < NTAP && I8 < TAPS) begin : g_s8
        assign x8_i = line_i[I8*SW+:SW];
        assign x8_q = line_q[I8*SW+:SW];
      end else begin : g_z8
        assign x8_i = {SW{1'b0}};
        assign x8_q = {SW{1'b0}};
      end
      if (m < 31 && I16 < TAPS) begin : g_s16
        assign x16_i = line_i[I16*SW+:SW];
        assign x16_q = line_q[I16*SW+:SW];
      end else begin : g_z16
        assign x16_i = {SW{1'b0}};
        assign x16_q = {SW{1'b0}};
      end
      if (m < 31 && I32 < TAPS) begin : g_s32
        assign x32_i = line_i[I32*SW+:SW];
        assign x32_q = line_q[I32*SW+:SW];
      end else begin : g_z32
        assign x32_i = {SW{1'b0}};
        assign x32_q = {SW{1'b0}};
      end
      if (m < NTAP) begin : g_c
        assign c = coef[2*m+:2];
      end else begin : g_cz
        assign c = NPL_TERN_ZERO;
      end

      always @* begin
        case (spacing)
          SP4: begin
            x_i = x4_i;
            x_q = x4_q;
          end
          SP8: begin
            x_i = x8_i;
            x_q = x8_q;
          end
          SP16: begin
            x_i = x16_i;
            x_q = x16_q;
          end
          default: begin
            x_i = x32_i;
            x_q = x32_q;
          end
        endcase
      end

      assign prod_i[m*PW+:PW] = (c == NPL_TERN_POS) ? {x_i[SW-1], x_i} :
                                (c == NPL_TERN_NEG) ? -{x_i[SW-1], x_i} : {PW{1'b0}};
      assign prod_q[m*PW+:PW] = (c == NPL_TERN_POS) ? {x_q[SW-1], x_q} :
                                (c == NPL_TERN_NEG) ? -{x_q[SW-1], x_q} : {PW{1'b0}};
    end
  endgenerate

  // three levels to groups of eight
  wire [64*(PW+1)-1:0] lv1_i;
  wire [64*(PW+1)-1:0] lv1_q;
  wire [32*(PW+2)-1:0] lv2_i;
  wire [32*(PW+2)-1:0] lv2_q;
  wire [16*GW-1:0] lv3_i;
  wire [16*GW-1:0] lv3_q;

  genvar k;
  generate
    for (k = 0; k < 64; k = k + 1) begin : g_lv1
      assign lv1_i[k*(PW+1)+:PW+1] = $signed(prod_i[2*k*PW+:PW]) + $signed(prod_i[(2*k+1)*PW+:PW]);
      assign lv1_q[k*(PW+1)+:PW+1] = $signed(prod_q[2*k*PW+:PW]) + $signed(prod_q[(2*k+1)*PW+:PW]);
    end
    for (k = 0; k < 32; k = k + 1) begin : g_lv2
      assign lv2_i[k*(PW+2)+:PW+2] = $signed(
          lv1_i[2*k*(PW+1)+:PW+1]
      ) + $signed(
          lv1_i[(2*k+1)*(PW+1)+:PW+1]
      );
      assign lv2_q[k*(PW+2)+:PW+2] = $signed(
          lv1_q[2*k*(PW+1)+:PW+1]
      ) + $signed(
          lv1_q[(2*k+1)*(PW+1)+:PW+1]
      );
    end
    for (k = 0; k < 16; k = k + 1) begin : g_lv3
      assign lv3_i[k*GW+:GW] = $signed(
          lv2_i[2*k*(PW+2)+:PW+2]
      ) + $signed(
          lv2_i[(2*k+1)*(PW+2)+:PW+2]
      );
      assign lv3_q[k*GW+:GW] = $signed(
          lv2_q[2*k*(PW+2)+:PW+2]
      ) + $signed(
          lv2_q[(2*k+1)*(PW+2)+:PW+2]
      );
    end
  endgenerate

  reg [16*GW-1:0] group_i_s1;
  reg [16*GW-1:0] group_q_s1;
  reg             k31_s1;
  reg             long_s1;

  always @(posedge clk) begin
    group_i_s1 <= lv3_i;
    group_q_s1 <= lv3_q;
    k31_s1 <= k31;
    long_s1 <= long_code;
  end

  // two levels to quarters
  wire [8*(GW+1)-1:0] lv4_i;
  wire [8*(GW+1)-1:0] lv4_q;
  wire [4*QW-1:0] lv5_i;
  wire [4*QW-1:0] lv5_q;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_lv4
      assign lv4_i[k*(GW+1)+:GW+1] = $signed(
          group_i_s1[2*k*GW+:GW]
      ) + $signed(
          group_i_s1[(2*k+1)*GW+:GW]
      );
      assign lv4_q[k*(GW+1)+:GW+1] = $signed(
          group_q_s1[2*k*GW+:GW]
      ) + $signed(
          group_q_s1[(2*k+1)*GW+:GW]
      );
    end
    for (k = 0; k < 4; k = k + 1) begin : g_lv5
      assign lv5_i[k*QW+:QW] = $signed(
          lv4_i[2*k*(GW+1)+:GW+1]
      ) + $signed(
          lv4_i[(2*k+1)*(GW+1)+:GW+1]
      );
      assign lv5_q[k*QW+:QW] = $signed(
          lv4_q[2*k*(GW+1)+:GW+1]
      ) + $signed(
          lv4_q[(2*k+1)*(GW+1)+:GW+1]
      );
    end
  endgenerate

  // The taps are held in reverse code order, so the last quarter of the code
  // comes first. Short codes use one group of eight a quarter.
  reg     [4*QW-1:0] quart_i_s2;
  reg     [4*QW-1:0] quart_q_s2;
  reg                long_s2;

  integer            q;
  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      if (k31_s1) begin
        quart_i_s2[q*QW+:QW] <= {{2{group_i_s1[(3-q)*GW+GW-1]}}, group_i_s1[(3-q)*GW+:GW]};
        quart_q_s2[q*QW+:QW] <= {{2{group_q_s1[(3-q)*GW+GW-1]}}, group_q_s1[(3-q)*GW+:GW]};
      end else begin
        quart_i_s2[q*QW+:QW] <= lv5_i[(3-q)*QW+:QW];
        quart_q_s2[q*QW+:QW] <= lv5_q[(3-q)*QW+:QW];
      end
    end
    long_s2 <= long_s1;
  end

  // halves and full sum
  wire [HW-1:0] half0_i = $signed(quart_i_s2[0*QW+:QW]) + $signed(quart_i_s2[1*QW+:QW]);
  wire [HW-1:0] half0_q = $signed(quart_q_s2[0*QW+:QW]) + $signed(quart_q_s2[1*QW+:QW]);
  wire [HW-1:0] half1_i = $signed(quart_i_s2[2*QW+:QW]) + $signed(quart_i_s2[3*QW+:QW]);
  wire [HW-1:0] half1_q = $signed(quart_q_s2[2*QW+:QW]) + $signed(quart_q_s2[3*QW+:QW]);
  wire [NPL_MF_W-1:0] sum_i = $signed(half0_i) + $signed(half1_i);
  wire [NPL_MF_W-1:0] sum_q = $signed(half0_q) + $signed(half1_q);

  always @(posedge clk) begin
    full_i  <= sum_i;
    full_q  <= sum_q;
    quart_i <= quart_i_s2;
    quart_q <= quart_q_s2;
    if (long_s2) begin
      seg0_i <= {{(NPL_MF_W - HW) {half0_i[HW-1]}}, half0_i};
      seg0_q <= {{(NPL_MF_W - HW) {half0_q[HW-1]}}, half0_q};
      seg1_i <= {{(NPL_MF_W - HW) {half1_i[HW-1]}}, half1_i};
      seg1_q <= {{(NPL_MF_W - HW) {half1_q[HW-1]}}, half1_q};
    end else begin
      seg0_i <= sum_i;
      seg0_q <= sum_q;
      seg1_i <= {NPL_MF_W{1'b0}};
      seg1_q <= {NPL_MF_W{1'b0}};
    end
  end

endmodule
