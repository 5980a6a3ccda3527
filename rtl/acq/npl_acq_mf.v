module npl_acq_mf #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    in_vld,
    in_i,
    in_q,
    line_vld,
    line_tap,
    line_spacing,
    line_k31,
    line_long,
    line_coef_new,
    line_coef_old,
    line_lane_old,
    mf_vld,
    mf_tap,
    mf_i,
    mf_q,
    seg_i,
    seg_q,
    quart_i,
    quart_q
);

  `include "npl_defs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire in_vld;
  input wire [NPL_LANES*NPL_TRK_W-1:0] in_i;
  input wire [NPL_LANES*NPL_TRK_W-1:0] in_q;
  input wire line_vld;
  input wire [NPL_TAP_W-1:0] line_tap;
  input wire [1:0] line_spacing;
  input wire line_k31;
  input wire line_long;
  input wire [NPL_CODE_MAX*2-1:0] line_coef_new;
  input wire [NPL_CODE_MAX*2-1:0] line_coef_old;
  input wire [NPL_LANES-1:0] line_lane_old;
  output reg mf_vld;
  output reg [NPL_TAP_W-1:0] mf_tap;
  output wire [NPL_LANES*NPL_MF_W-1:0] mf_i;
  output wire [NPL_LANES*NPL_MF_W-1:0] mf_q;
  output wire [2*NPL_LANES*NPL_MF_W-1:0] seg_i;
  output wire [2*NPL_LANES*NPL_MF_W-1:0] seg_q;
  output wire [4*NPL_LANES*NPL_ACQ_QSUM_W-1:0] quart_i;
  output wire [4*NPL_LANES*NPL_ACQ_QSUM_W-1:0] quart_q;

  localparam SW = NPL_TRK_W;
  localparam LINE_W = CIR_TAPS * SW;

  // Sample 0 of the line is the newest one, lane 7 of the last valid cycle.
  reg [LINE_W-1:0] line_i;
  reg [LINE_W-1:0] line_q;
  wire [NPL_LANES*SW-1:0] rev_i;
  wire [NPL_LANES*SW-1:0] rev_q;

  genvar j;
  generate
    for (j = 0; j < NPL_LANES; j = j + 1) begin : g_rev
      assign rev_i[j*SW+:SW] = in_i[(NPL_LANES-1-j)*SW+:SW];
      assign rev_q[j*SW+:SW] = in_q[(NPL_LANES-1-j)*SW+:SW];
    end
  endgenerate

  always @(posedge clk) begin
    if (in_vld) begin
      line_i <= {line_i[LINE_W-NPL_LANES*SW-1:0], rev_i};
      line_q <= {line_q[LINE_W-NPL_LANES*SW-1:0], rev_q};
    end
  end

  // lanes
  generate
    for (j = 0; j < NPL_LANES; j = j + 1) begin : g_lane
      npl_acq_mf_lane #(
          .LANE(j),
          .TAPS(CIR_TAPS)
      ) u_lane (
          .clk      (clk),
          .line_i   (line_i),
          .line_q   (line_q),
          .spacing  (line_spacing),
          .k31      (line_k31),
          .long_code(line_long),
          .coef     (line_lane_old[j] ? line_coef_old : line_coef_new),
          .full_i   (mf_i[j*NPL_MF_W+:NPL_MF_W]),
          .full_q   (mf_q[j*NPL_MF_W+:NPL_MF_W]),
          .seg0_i   (seg_i[(2*j)*NPL_MF_W+:NPL_MF_W]),
          .seg0_q   (seg_q[(2*j)*NPL_MF_W+:NPL_MF_W]),
          .seg1_i   (seg_i[(2*j+1)*NPL_MF_W+:NPL_MF_W]),
          .seg1_q   (seg_q[(2*j+1)*NPL_MF_W+:NPL_MF_W]),
          .quart_i  (quart_i[4*j*NPL_ACQ_QSUM_W+:4*NPL_ACQ_QSUM_W]),
          .quart_q  (quart_q[4*j*NPL_ACQ_QSUM_W+:4*NPL_ACQ_QSUM_W])
      );
    end
  endgenerate

  // valid and tap beside the trees
  reg                 vld_s1;
  reg                 vld_s2;
  reg [NPL_TAP_W-1:0] tap_s1;
  reg [NPL_TAP_W-1:0] tap_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
      vld_s2 <= 1'b0;
      mf_vld <= 1'b0;
    end else if (srst) begin
      vld_s1 <= 1'b0;
      vld_s2 <= 1'b0;
      mf_vld <= 1'b0;
    end else begin
      vld_s1 <= line_vld;
      vld_s2 <= vld_s1;
      mf_vld <= vld_s2;
    end
  end

  always @(posedge clk) begin
    tap_s1 <= line_tap;
    tap_s2 <= tap_s1;
    mf_tap <= tap_s2;
  end

endmodule
