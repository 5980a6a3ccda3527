module npl_acq_win (
    clk,
    rst_n,
    srst,
    enable,
    win,
    cthr,
    period,
    d_vld,
    d_i,
    d_q,
    d_tap,
    cand_vld,
    cand_tap,
    cand_i,
    cand_q,
    sect_vld,
    sect_tap,
    sect
);

  `include "npl_defs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire enable;
  input wire [2:0] win;
  input wire [NPL_ACQ_CTHR_W-1:0] cthr;
  input wire [NPL_TAP_W:0] period;
  input wire d_vld;
  input wire [NPL_LANES*NPL_D_W-1:0] d_i;
  input wire [NPL_LANES*NPL_D_W-1:0] d_q;
  input wire [NPL_TAP_W-1:0] d_tap;
  output reg cand_vld;
  output reg [NPL_TAP_W-1:0] cand_tap;
  output reg [NPL_D_W-1:0] cand_i;
  output reg [NPL_D_W-1:0] cand_q;
  output wire sect_vld;
  output wire [NPL_TAP_W-1:0] sect_tap;
  output reg [NPL_LANES*NPL_ACQ_SECT_W-1:0] sect;

  localparam SW = NPL_D_W + 2;
  localparam MW = NPL_ACQ_MAG_W;
  localparam IW = NPL_LANE_W;
  localparam ENTRY_W = 1 + MW + IW + 2 * SW;

  // window sums ending at each lane
  reg [3*NPL_D_W-1:0] prev_i;
  reg [3*NPL_D_W-1:0] prev_q;
  wire [11*NPL_D_W-1:0] ext_i = {d_i, prev_i};
  wire [11*NPL_D_W-1:0] ext_q = {d_q, prev_q};
  reg [NPL_LANES*SW-1:0] sum_i;
  reg [NPL_LANES*SW-1:0] sum_q;
  integer j;
  integer w;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      sum_i[j*SW+:SW] = {SW{1'b0}};
      sum_q[j*SW+:SW] = {SW{1'b0}};
      for (w = 0; w < 4; w = w + 1) begin
        if (w < win || (w == 0)) begin
          sum_i[j*SW+:SW] = sum_i[j*SW+:SW] +
              {{2{ext_i[(j+3-w)*NPL_D_W+NPL_D_W-1]}}, ext_i[(j+3-w)*NPL_D_W+:NPL_D_W]};
          sum_q[j*SW+:SW] = sum_q[j*SW+:SW] +
              {{2{ext_q[(j+3-w)*NPL_D_W+NPL_D_W-1]}}, ext_q[(j+3-w)*NPL_D_W+:NPL_D_W]};
        end
      end
    end
  end

  wire [     NPL_TAP_W:0] tap_end = {1'b0, d_tap} + 11'd8;
  wire                    edge_now = (d_tap == 0) || (tap_end > period);
  wire [     NPL_TAP_W:0] edge_lane_now = (d_tap == 0) ? 11'd0 : period - {1'b0, d_tap};

  reg                     vld_s1;
  reg  [NPL_LANES*SW-1:0] sum_i_s1;
  reg  [NPL_LANES*SW-1:0] sum_q_s1;
  reg  [   NPL_TAP_W-1:0] tap_s1;
  reg                     edge_s1;
  reg  [            IW:0] edge_lane_s1;

  always @(posedge clk) begin
    if (d_vld) begin
      prev_i <= d_i[5*NPL_D_W+:3*NPL_D_W];
      prev_q <= d_q[5*NPL_D_W+:3*NPL_D_W];
    end
    sum_i_s1 <= sum_i;
    sum_q_s1 <= sum_q;
    tap_s1 <= d_tap;
    edge_s1 <= edge_now;
    edge_lane_s1 <= edge_lane_now[IW:0];
  end

  // absolute values
  reg [NPL_LANES*SW-1:0] abs_i_a;
  reg [NPL_LANES*SW-1:0] abs_q_a;
  reg [NPL_LANES*SW-1:0] sum_i_a;
  reg [NPL_LANES*SW-1:0] sum_q_a;
  reg [   NPL_TAP_W-1:0] tap_a;
  reg                    edge_a;
  reg [            IW:0] edge_lane_a;
  reg                    vld_a;

  always @(posedge clk) begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      abs_i_a[j*SW+:SW] <= sum_i_s1[j*SW+SW-1] ? -sum_i_s1[j*SW+:SW] : sum_i_s1[j*SW+:SW];
      abs_q_a[j*SW+:SW] <= sum_q_s1[j*SW+SW-1] ? -sum_q_s1[j*SW+:SW] : sum_q_s1[j*SW+:SW];
    end
    sum_i_a <= sum_i_s1;
    sum_q_a <= sum_q_s1;
    tap_a <= tap_s1;
    edge_a <= edge_s1;
    edge_lane_a <= edge_lane_s1;
  end

  // magnitude as max + min / 2, and the candidate threshold
  reg [NPL_LANES*MW-1:0] mag_s2;
  reg [   NPL_LANES-1:0] over_s2;
  reg [NPL_LANES*SW-1:0] sum_i_s2;
  reg [NPL_LANES*SW-1:0] sum_q_s2;
  reg [   NPL_TAP_W-1:0] tap_s2;
  reg                    edge_s2;
  reg [            IW:0] edge_lane_s2;
  reg                    vld_s2;
  reg [          SW-1:0] abs_i;
  reg [          SW-1:0] abs_q;
  reg [NPL_LANES*MW-1:0] mag;
  reg [NPL_LANES*NPL_ACQ_SECT_W-1:0] sect_next;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      abs_i = abs_i_a[j*SW+:SW];
      abs_q = abs_q_a[j*SW+:SW];
      if (abs_i > abs_q)
        mag[j*MW+:MW] = {{(MW - SW) {1'b0}}, abs_i} + {{(MW - SW + 1) {1'b0}}, abs_q[SW-1:1]};
      else mag[j*MW+:MW] = {{(MW - SW) {1'b0}}, abs_q} + {{(MW - SW + 1) {1'b0}}, abs_i[SW-1:1]};
    end
  end

  // Turn of each window sum in eighths, ties toward the smaller turn. tan(pi/8) is taken
  // as 53/128. Beyond 5/16 turn the branch is unknown, so those sums give 0.
  reg [SW+6:0] near;
  reg [SW+6:0] far;
  reg [NPL_ACQ_SECT_W-1:0] turn;
  reg [SW-1:0] rail_i;
  reg [SW-1:0] rail_q;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      rail_i = abs_i_a[j*SW+:SW];
      rail_q = abs_q_a[j*SW+:SW];
      near = {7'd0, rail_q} << 7;
      far = {7'd0, rail_i} * 7'd53;
      if (near <= far) begin
        turn = 3'd0;
      end else if (!sum_i_a[j*SW+SW-1]) begin
        turn = ({7'd0, rail_q} * 7'd53 <= {7'd0, rail_i} << 7) ? 3'd1 : 3'd2;
      end else begin
        turn = ({7'd0, rail_i} << 7 <= {7'd0, rail_q} * 7'd53) ? 3'd2 : 3'd0;
      end
      if (sum_q_a[j*SW+SW-1]) turn = -turn;
      sect_next[j*NPL_ACQ_SECT_W+:NPL_ACQ_SECT_W] = turn;
    end
  end

  always @(posedge clk) begin
    sect <= sect_next;
  end

  assign sect_vld = vld_s2;
  assign sect_tap = tap_s2;

  always @(posedge clk) begin
    mag_s2 <= mag;
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      over_s2[j] <= mag[j*MW+:MW] > cthr;
    end
    sum_i_s2 <= sum_i_a;
    sum_q_s2 <= sum_q_a;
    tap_s2 <= tap_a;
    edge_s2 <= edge_a;
    edge_lane_s2 <= edge_lane_a;
  end

  // Lanes before the edge close the old symbol and the rest open the new one,
  // so each lane goes into two masked trees.
  function [ENTRY_W-1:0] pick;
    input [ENTRY_W-1:0] a;
    input [ENTRY_W-1:0] b;
    begin
      if (b[ENTRY_W-1] && (!a[ENTRY_W-1] || b[ENTRY_W-2-:MW] > a[ENTRY_W-2-:MW])) pick = b;
      else pick = a;
    end
  endfunction

  reg [NPL_LANES*ENTRY_W-1:0] leaf_old;
  reg [NPL_LANES*ENTRY_W-1:0] leaf_new;
  reg [        4*ENTRY_W-1:0] mid_old;
  reg [        4*ENTRY_W-1:0] mid_new;
  reg [        2*ENTRY_W-1:0] top_old_s3;
  reg [        2*ENTRY_W-1:0] top_new_s3;
  reg [        NPL_TAP_W-1:0] tap_s3;
  reg                         edge_s3;
  reg                         vld_s3;
  reg                         over;
  reg [               IW-1:0] lane;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      over = over_s2[j];
      lane = j[IW-1:0];
      leaf_old[j*ENTRY_W+:ENTRY_W] = {
        over && (!edge_s2 || j < edge_lane_s2),
        mag_s2[j*MW+:MW],
        lane,
        sum_i_s2[j*SW+:SW],
        sum_q_s2[j*SW+:SW]
      };
      leaf_new[j*ENTRY_W+:ENTRY_W] = {
        over && edge_s2 && j >= edge_lane_s2,
        mag_s2[j*MW+:MW],
        lane,
        sum_i_s2[j*SW+:SW],
        sum_q_s2[j*SW+:SW]
      };
    end
    for (j = 0; j < 4; j = j + 1) begin
      mid_old[j*ENTRY_W+:ENTRY_W] =
          pick(leaf_old[2*j*ENTRY_W+:ENTRY_W], leaf_old[(2*j+1)*ENTRY_W+:ENTRY_W]);
      mid_new[j*ENTRY_W+:ENTRY_W] =
          pick(leaf_new[2*j*ENTRY_W+:ENTRY_W], leaf_new[(2*j+1)*ENTRY_W+:ENTRY_W]);
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < 2; j = j + 1) begin
      top_old_s3[j*ENTRY_W+:ENTRY_W] <= pick(
          mid_old[2*j*ENTRY_W+:ENTRY_W], mid_old[(2*j+1)*ENTRY_W+:ENTRY_W]
      );
      top_new_s3[j*ENTRY_W+:ENTRY_W] <= pick(
          mid_new[2*j*ENTRY_W+:ENTRY_W], mid_new[(2*j+1)*ENTRY_W+:ENTRY_W]
      );
    end
    tap_s3  <= tap_s2;
    edge_s3 <= edge_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
      vld_a  <= 1'b0;
      vld_s2 <= 1'b0;
      vld_s3 <= 1'b0;
    end else if (srst || !enable) begin
      vld_s1 <= 1'b0;
      vld_a  <= 1'b0;
      vld_s2 <= 1'b0;
      vld_s3 <= 1'b0;
    end else begin
      vld_s1 <= d_vld;
      vld_a  <= vld_s1;
      vld_s2 <= vld_a;
      vld_s3 <= vld_s2;
    end
  end

  // running best of the symbol
  wire [ENTRY_W-1:0] cyc_old = pick(top_old_s3[0+:ENTRY_W], top_old_s3[ENTRY_W+:ENTRY_W]);
  wire [ENTRY_W-1:0] cyc_new = pick(top_new_s3[0+:ENTRY_W], top_new_s3[ENTRY_W+:ENTRY_W]);
  reg [ENTRY_W-1:0] best;
  reg [NPL_TAP_W-1:0] best_base;
  wire [ENTRY_W-1:0] closed = pick(best, cyc_old);
  wire closed_new = cyc_old[ENTRY_W-1] && (!best[ENTRY_W-1] || cyc_old[ENTRY_W-2-:MW] > best[ENTRY_W-2-:MW]);
  wire [NPL_TAP_W-1:0] closed_base = closed_new ? tap_s3 : best_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best <= {ENTRY_W{1'b0}};
      best_base <= {NPL_TAP_W{1'b0}};
    end else if (srst || !enable) begin
      best <= {ENTRY_W{1'b0}};
      best_base <= {NPL_TAP_W{1'b0}};
    end else if (vld_s3) begin
      if (edge_s3) begin
        best <= cyc_new;
        best_base <= tap_s3;
      end else begin
        best <= closed;
        best_base <= closed_base;
      end
    end
  end

  // closed symbol, then its window start tap and saturated sums
  reg                 fire;
  reg [  ENTRY_W-1:0] shut;
  reg [NPL_TAP_W-1:0] shut_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire <= 1'b0;
      cand_vld <= 1'b0;
    end else if (srst || !enable) begin
      fire <= 1'b0;
      cand_vld <= 1'b0;
    end else begin
      fire <= vld_s3 && edge_s3 && closed[ENTRY_W-1];
      cand_vld <= fire;
    end
  end

  always @(posedge clk) begin
    shut <= closed;
    shut_base <= closed_base;
  end

  wire [IW-1:0] shut_lane = shut[2*SW+:IW];
  wire [NPL_TAP_W+1:0] start_raw = {2'b00, shut_base} + {{(NPL_TAP_W - 1) {1'b0}}, shut_lane} + 12'd1 -
      {{(NPL_TAP_W - 1) {1'b0}}, win};
  wire [NPL_TAP_W+1:0] start_wrap = start_raw[NPL_TAP_W+1] ? start_raw + period :
                                    (start_raw >= {1'b0, period}) ? start_raw - period : start_raw;
  wire [SW-1:0] shut_i = shut[SW+:SW];
  wire [SW-1:0] shut_q = shut[0+:SW];

  function [NPL_D_W-1:0] sat;
    input [SW-1:0] v;
    begin
      if (v[SW-1] && !(&v[SW-2:NPL_D_W-1])) sat = {1'b1, {(NPL_D_W - 1) {1'b0}}};
      else if (!v[SW-1] && (|v[SW-2:NPL_D_W-1])) sat = {1'b0, {(NPL_D_W - 1) {1'b1}}};
      else sat = v[NPL_D_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    cand_tap <= start_wrap[NPL_TAP_W-1:0];
    cand_i   <= sat(shut_i);
    cand_q   <= sat(shut_q);
  end

endmodule
