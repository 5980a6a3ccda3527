module npl_acq_derot (
    clk,
    rst_n,
    srst,
    enable,
    rotate,
    period,
    sect_vld,
    sect_tap,
    sect,
    in_vld,
    in_tap,
    quart_i,
    quart_q,
    out_vld,
    out_tap,
    out_i,
    out_q
);

  `include "npl_defs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire enable;
  input wire rotate;
  input wire [NPL_TAP_W:0] period;
  input wire sect_vld;
  input wire [NPL_TAP_W-1:0] sect_tap;
  input wire [NPL_LANES*NPL_ACQ_SECT_W-1:0] sect;
  input wire in_vld;
  input wire [NPL_TAP_W-1:0] in_tap;
  input wire [4*NPL_LANES*NPL_ACQ_QSUM_W-1:0] quart_i;
  input wire [4*NPL_LANES*NPL_ACQ_QSUM_W-1:0] quart_q;
  output reg out_vld;
  output reg [NPL_TAP_W-1:0] out_tap;
  output reg [NPL_LANES*NPL_MF_W-1:0] out_i;
  output reg [NPL_LANES*NPL_MF_W-1:0] out_q;

  localparam QSW = NPL_ACQ_QSUM_W;
  localparam SCW = NPL_ACQ_SECT_W;
  localparam AW = NPL_ACQ_QUAD_W;
  localparam ENTRY_W = SCW + 1;
  localparam QUAD_BITS = 4 * ENTRY_W;
  localparam PW = QSW + 1;
  localparam RW = PW + 11;
  localparam [AW-1:0] LAST_QUAD = NPL_ACQ_QUADS - 1;

  integer j;

  // Each lane of a cycle is one tap. The search grid keeps taps on multiples of 4, so
  // lanes 0 to 3 and 4 to 7 each fill one quad of the sector memory.
  function [AW-1:0] quad_a;
    input [NPL_TAP_W-1:0] tap;
    begin
      quad_a = tap[AW+1:2];
    end
  endfunction

  function [AW-1:0] quad_b;
    input [NPL_TAP_W-1:0] tap;
    input [NPL_TAP_W:0] len;
    reg [NPL_TAP_W:0] next;
    begin
      next = {1'b0, tap} + 11'd4;
      if (next >= len) next = next - len;
      quad_b = next[AW+1:2];
    end
  endfunction

  // sector memory: per tap the last turn and whether the symbol before gave the same
  reg [QUAD_BITS-1:0] mem[0:NPL_ACQ_QUADS-1];

  wire [AW-1:0] wr_quad_a = quad_a(sect_tap);
  wire [AW-1:0] wr_quad_b = quad_b(sect_tap, period);
  wire wr_ok = sect_vld && rotate && (wr_quad_a <= LAST_QUAD) && (wr_quad_b <= LAST_QUAD);
  wire [2*QUAD_BITS-1:0] wr_old = {mem[wr_quad_b], mem[wr_quad_a]};
  reg [2*QUAD_BITS-1:0] wr_new;
  reg [SCW-1:0] turn_new;
  reg [SCW-1:0] turn_old;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      turn_new = sect[j*SCW+:SCW];
      turn_old = wr_old[j*ENTRY_W+:SCW];
      wr_new[j*ENTRY_W+:ENTRY_W] = {turn_new == turn_old, turn_new};
    end
  end

  always @(posedge clk) begin
    if (wr_ok) begin
      mem[wr_quad_a] <= wr_new[0+:QUAD_BITS];
      mem[wr_quad_b] <= wr_new[QUAD_BITS+:QUAD_BITS];
    end
  end

  // Stored symbols counted per lane, because a symbol edge can fall inside a cycle. A
  // turn is used from the fourth stored symbol on, when both of its entries were written
  // by complete symbols of this search.
  wire [NPL_TAP_W:0] tap_end = {1'b0, in_tap} + 11'd8;
  wire edge_now = (in_tap == 0) || (tap_end > period);
  wire [NPL_TAP_W:0] edge_lane = (in_tap == 0) ? 11'd0 : period - {1'b0, in_tap};
  reg [2:0] count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= 3'd0;
    else if (srst || !enable) count <= 3'd0;
    else if (in_vld && edge_now && count != 3'd4) count <= count + 3'd1;
  end

  wire [AW-1:0] rd_quad_a = quad_a(in_tap);
  wire [AW-1:0] rd_quad_b = quad_b(in_tap, period);
  wire rd_ok = rotate && (rd_quad_a <= LAST_QUAD) && (rd_quad_b <= LAST_QUAD);
  wire [2*QUAD_BITS-1:0] rd_entry = {mem[rd_quad_b], mem[rd_quad_a]};
  reg [NPL_LANES-1:0] ready;
  reg [NPL_LANES*SCW-1:0] turn_use;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      ready[j] = (count == 3'd4) || ((count == 3'd3) && edge_now && (j >= edge_lane));
      if (rd_ok && ready[j] && rd_entry[j*ENTRY_W+SCW])
        turn_use[j*SCW+:SCW] = rd_entry[j*ENTRY_W+:SCW];
      else turn_use[j*SCW+:SCW] = {SCW{1'b0}};
    end
  end

  // Quarter q turns by -s (2q - 3) / 64 turn. Quarters 1 and 2, and 0 and 3, turn by
  // opposite angles, so each pair takes its sum times the cosine and its difference times
  // the sine. The sign of s only swaps the difference.
  function [PW-1:0] wide;
    input [QSW-1:0] v;
    begin
      wide = {v[QSW-1], v};
    end
  endfunction

  reg [NPL_LANES*PW-1:0] inner_sum_i;
  reg [NPL_LANES*PW-1:0] inner_sum_q;
  reg [NPL_LANES*PW-1:0] inner_dif_i;
  reg [NPL_LANES*PW-1:0] inner_dif_q;
  reg [NPL_LANES*PW-1:0] outer_sum_i;
  reg [NPL_LANES*PW-1:0] outer_sum_q;
  reg [NPL_LANES*PW-1:0] outer_dif_i;
  reg [NPL_LANES*PW-1:0] outer_dif_q;
  reg [NPL_LANES*2-1:0] size_next;
  reg [PW-1:0] q0_i;
  reg [PW-1:0] q1_i;
  reg [PW-1:0] q2_i;
  reg [PW-1:0] q3_i;
  reg [PW-1:0] q0_q;
  reg [PW-1:0] q1_q;
  reg [PW-1:0] q2_q;
  reg [PW-1:0] q3_q;
  reg back;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      q0_i = wide(quart_i[(4*j+0)*QSW+:QSW]);
      q1_i = wide(quart_i[(4*j+1)*QSW+:QSW]);
      q2_i = wide(quart_i[(4*j+2)*QSW+:QSW]);
      q3_i = wide(quart_i[(4*j+3)*QSW+:QSW]);
      q0_q = wide(quart_q[(4*j+0)*QSW+:QSW]);
      q1_q = wide(quart_q[(4*j+1)*QSW+:QSW]);
      q2_q = wide(quart_q[(4*j+2)*QSW+:QSW]);
      q3_q = wide(quart_q[(4*j+3)*QSW+:QSW]);
      back = turn_use[j*SCW+SCW-1];
      inner_sum_i[j*PW+:PW] = q1_i + q2_i;
      inner_sum_q[j*PW+:PW] = q1_q + q2_q;
      inner_dif_i[j*PW+:PW] = back ? q2_i - q1_i : q1_i - q2_i;
      inner_dif_q[j*PW+:PW] = back ? q2_q - q1_q : q1_q - q2_q;
      outer_sum_i[j*PW+:PW] = q0_i + q3_i;
      outer_sum_q[j*PW+:PW] = q0_q + q3_q;
      outer_dif_i[j*PW+:PW] = back ? q3_i - q0_i : q0_i - q3_i;
      outer_dif_q[j*PW+:PW] = back ? q3_q - q0_q : q0_q - q3_q;
      size_next[j*2+:2] = back ? 2'd0 - turn_use[j*SCW+:2] : turn_use[j*SCW+:2];
    end
  end

  reg [NPL_LANES*PW-1:0] inner_sum_i_r1;
  reg [NPL_LANES*PW-1:0] inner_sum_q_r1;
  reg [NPL_LANES*PW-1:0] inner_dif_i_r1;
  reg [NPL_LANES*PW-1:0] inner_dif_q_r1;
  reg [NPL_LANES*PW-1:0] outer_sum_i_r1;
  reg [NPL_LANES*PW-1:0] outer_sum_q_r1;
  reg [NPL_LANES*PW-1:0] outer_dif_i_r1;
  reg [NPL_LANES*PW-1:0] outer_dif_q_r1;
  reg [NPL_LANES*2-1:0] size_r1;
  reg [NPL_TAP_W-1:0] tap_r1;
  reg vld_r1;

  always @(posedge clk) begin
    inner_sum_i_r1 <= inner_sum_i;
    inner_sum_q_r1 <= inner_sum_q;
    inner_dif_i_r1 <= inner_dif_i;
    inner_dif_q_r1 <= inner_dif_q;
    outer_sum_i_r1 <= outer_sum_i;
    outer_sum_q_r1 <= outer_sum_q;
    outer_dif_i_r1 <= outer_dif_i;
    outer_dif_q_r1 <= outer_dif_q;
    size_r1 <= size_next;
    tap_r1 <= in_tap;
  end

  // Coefficients of 256 times the cosine and sine of 1/64, 2/64, 3/64 and 6/64 turn. Every
  // pair lies within 0.1 % of 256 in magnitude, so a turned value keeps the gain of a plain one.
  function [RW-1:0] times;
    input [PW-1:0] v;
    input [8:0] coef;
    begin
      times = {{(RW - PW) {v[PW-1]}}, v} * {{(RW - 9) {1'b0}}, coef};
    end
  endfunction

  function [8:0] inner_cos;
    input [1:0] size;
    begin
      case (size)
        2'd1: inner_cos = 9'd255;
        2'd2: inner_cos = 9'd251;
        default: inner_cos = 9'd256;
      endcase
    end
  endfunction

  function [8:0] inner_sin;
    input [1:0] size;
    begin
      case (size)
        2'd1: inner_sin = 9'd25;
        2'd2: inner_sin = 9'd50;
        default: inner_sin = 9'd0;
      endcase
    end
  endfunction

  function [8:0] outer_cos;
    input [1:0] size;
    begin
      case (size)
        2'd1: outer_cos = 9'd245;
        2'd2: outer_cos = 9'd213;
        default: outer_cos = 9'd256;
      endcase
    end
  endfunction

  function [8:0] outer_sin;
    input [1:0] size;
    begin
      case (size)
        2'd1: outer_sin = 9'd74;
        2'd2: outer_sin = 9'd142;
        default: outer_sin = 9'd0;
      endcase
    end
  endfunction

  // turned sums with the rounding half added
  localparam [RW-1:0] HALF = 128;
  reg [NPL_LANES*RW-1:0] turned_i;
  reg [NPL_LANES*RW-1:0] turned_q;
  reg [1:0] size;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      size = size_r1[j*2+:2];
      turned_i[j*RW+:RW] = times(inner_sum_i_r1[j*PW+:PW], inner_cos(size)) -
          times(inner_dif_q_r1[j*PW+:PW], inner_sin(size)) +
          times(outer_sum_i_r1[j*PW+:PW], outer_cos(size)) -
          times(outer_dif_q_r1[j*PW+:PW], outer_sin(size)) + HALF;
      turned_q[j*RW+:RW] = times(inner_sum_q_r1[j*PW+:PW], inner_cos(size)) +
          times(inner_dif_i_r1[j*PW+:PW], inner_sin(size)) +
          times(outer_sum_q_r1[j*PW+:PW], outer_cos(size)) +
          times(outer_dif_i_r1[j*PW+:PW], outer_sin(size)) + HALF;
    end
  end

  reg [NPL_LANES*RW-1:0] turned_i_r2;
  reg [NPL_LANES*RW-1:0] turned_q_r2;
  reg [NPL_TAP_W-1:0] tap_r2;
  reg vld_r2;

  always @(posedge clk) begin
    turned_i_r2 <= turned_i;
    turned_q_r2 <= turned_q;
    tap_r2 <= tap_r1;
  end

  // A quarter sum holds at most 32 samples of the 10-bit tracker word, so a turned value
  // stays under 2^17 in magnitude and its top bits are dropped without a clip.
  reg [NPL_LANES*NPL_MF_W-1:0] scaled_i;
  reg [NPL_LANES*NPL_MF_W-1:0] scaled_q;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      scaled_i[j*NPL_MF_W+:NPL_MF_W] = turned_i_r2[j*RW+8+:NPL_MF_W];
      scaled_q[j*NPL_MF_W+:NPL_MF_W] = turned_q_r2[j*RW+8+:NPL_MF_W];
    end
  end

  always @(posedge clk) begin
    out_i   <= scaled_i;
    out_q   <= scaled_q;
    out_tap <= tap_r2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_r1  <= 1'b0;
      vld_r2  <= 1'b0;
      out_vld <= 1'b0;
    end else if (srst || !enable) begin
      vld_r1  <= 1'b0;
      vld_r2  <= 1'b0;
      out_vld <= 1'b0;
    end else begin
      vld_r1  <= in_vld;
      vld_r2  <= vld_r1;
      out_vld <= vld_r2;
    end
  end

endmodule
