module npl_acq_hist (
    clk,
    rst_n,
    srst,
    enable,
    period,
    long_code,
    qshift,
    seg_vld,
    seg_tap,
    seg_i,
    seg_q,
    rd_req,
    rd_addr,
    rd_gnt,
    rd_vld,
    rd_data,
    wr_slot,
    nsym,
    nf_sum,
    nf_hist,
    nf_two
);

  `include "npl_defs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire enable;
  input wire [NPL_TAP_W:0] period;
  input wire long_code;
  input wire [NPL_ACQ_QSHIFT_W-1:0] qshift;
  input wire seg_vld;
  input wire [NPL_TAP_W-1:0] seg_tap;
  input wire [2*NPL_LANES*NPL_MF_W-1:0] seg_i;
  input wire [2*NPL_LANES*NPL_MF_W-1:0] seg_q;
  input wire rd_req;
  input wire [NPL_ACQ_ROW_AW-1:0] rd_addr;
  output wire rd_gnt;
  output reg rd_vld;
  output reg [NPL_ACQ_ROW_W-1:0] rd_data;
  output reg [3:0] wr_slot;
  output reg [4:0] nsym;
  output reg [NPL_ACQ_NF_W-1:0] nf_sum;
  output reg [NPL_ACQ_NF_W+3:0] nf_hist;
  output reg [NPL_ACQ_NF_W:0] nf_two;

  localparam QW = NPL_ACQ_Q_W;
  localparam VW = 2 * QW;
  localparam NV = 2 * NPL_LANES;
  localparam [QW-1:0] QMAX = {1'b0, {(QW - 1) {1'b1}}};
  localparam [QW-1:0] QMIN = {1'b1, {(QW - 2) {1'b0}}, 1'b1};
  localparam EW = 2 * QW + 1;
  localparam LEW = EW + 1;
  localparam CW = LEW + 3;

  // quantize with rounding to a symmetric range
  function [QW-1:0] quant;
    input [NPL_MF_W-1:0] v;
    input [NPL_ACQ_QSHIFT_W-1:0] sh;
    reg [NPL_MF_W:0] r;
    reg [NPL_MF_W:0] s;
    begin
      r = {v[NPL_MF_W-1], v};
      if (sh != 0) r = r + ({{NPL_MF_W{1'b0}}, 1'b1} << (sh - 1));
      s = $signed(r) >>> sh;
      if ($signed(s) > $signed({{(NPL_MF_W + 1 - QW) {1'b0}}, QMAX})) quant = QMAX;
      else if ($signed(s) < $signed({{(NPL_MF_W + 1 - QW) {1'b1}}, QMIN})) quant = QMIN;
      else quant = s[QW-1:0];
    end
  endfunction

  reg [NV*VW-1:0] val;
  reg [NPL_ACQ_QSHIFT_W-1:0] qshift_r;

  // the shift is taken when the search starts and held until it ends
  always @(posedge clk) begin
    if (!enable) qshift_r <= qshift;
  end

  integer v;

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      val[v*VW+:VW] = {
        quant(seg_q[v*NPL_MF_W+:NPL_MF_W], qshift_r), quant(seg_i[v*NPL_MF_W+:NPL_MF_W], qshift_r)
      };
    end
  end

  wire [  NPL_TAP_W:0] tap_end = {1'b0, seg_tap} + 11'd8;
  wire                 edge_now = (seg_tap == 0) || (tap_end > period);
  wire [  NPL_TAP_W:0] edge_lane_now = (seg_tap == 0) ? 11'd0 : period - {1'b0, seg_tap};
  wire [  NPL_TAP_W:0] tap_b_sum = {1'b0, seg_tap} + 11'd4;
  wire [  NPL_TAP_W:0] tap_b = (tap_b_sum >= period) ? tap_b_sum - period : tap_b_sum;

  reg                  vld_h1;
  reg  [    NV*VW-1:0] val_h1;
  reg                  edge_h1;
  reg  [          3:0] edge_lane_h1;
  reg  [NPL_TAP_W-3:0] block_a_h1;
  reg  [NPL_TAP_W-3:0] block_b_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vld_h1 <= 1'b0;
    else if (srst || !enable) vld_h1 <= 1'b0;
    else vld_h1 <= seg_vld;
  end

  always @(posedge clk) begin
    val_h1 <= val;
    edge_h1 <= edge_now;
    edge_lane_h1 <= edge_lane_now[3:0];
    block_a_h1 <= seg_tap[NPL_TAP_W-1:2];
    block_b_h1 <= tap_b[NPL_TAP_W-1:2];
  end

  // energy of each lane, split at the symbol edge
  reg [NPL_LANES*LEW-1:0] lane_en;
  reg [CW-1:0] en_old;
  reg [CW-1:0] en_new;
  reg [EW-1:0] e0;
  reg [EW-1:0] e1;
  integer j;

  function [EW-1:0] energy;
    input [VW-1:0] x;
    reg signed [QW-1:0] a;
    reg signed [QW-1:0] b;
    begin
      a = x[QW-1:0];
      b = x[VW-1:QW];
      energy = a * a + b * b;
    end
  endfunction

  always @* begin
    en_old = {CW{1'b0}};
    en_new = {CW{1'b0}};
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      e0 = energy(val_h1[(2*j)*VW+:VW]);
      e1 = energy(val_h1[(2*j+1)*VW+:VW]);
      lane_en[j*LEW+:LEW] = {1'b0, e0} + {1'b0, e1};
      if (edge_h1 && j >= edge_lane_h1)
        en_new = en_new + {{(CW - LEW) {1'b0}}, lane_en[j*LEW+:LEW]};
      else en_old = en_old + {{(CW - LEW) {1'b0}}, lane_en[j*LEW+:LEW]};
    end
  end

  localparam NW = NPL_ACQ_NF_W;
  reg  [NW-1:0] nf_acc;
  wire [NW-1:0] nf_new = nf_acc + {{(NW - CW) {1'b0}}, en_old};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nf_acc <= {NPL_ACQ_NF_W{1'b0}};
      nf_sum <= {NPL_ACQ_NF_W{1'b0}};
      nsym   <= 5'd0;
    end else if (srst || !enable) begin
      nf_acc <= {NPL_ACQ_NF_W{1'b0}};
      nf_sum <= {NPL_ACQ_NF_W{1'b0}};
      nsym   <= 5'd0;
    end else if (vld_h1) begin
      if (edge_h1) begin
        nf_acc <= {{(NPL_ACQ_NF_W - CW) {1'b0}}, en_new};
        nf_sum <= nf_new;
        if (nsym != 5'd31) nsym <= nsym + 1'b1;
      end else begin
        nf_acc <= nf_acc + {{(NPL_ACQ_NF_W - CW) {1'b0}}, en_old};
      end
    end
  end

  // The noise floor of a test is taken over the symbols that its DFT reads: the last
  // 15 complete symbols, or 3 with two segments, newest first, or the last two for the
  // early test.
  reg  [15*NW-1:0] nf_line;
  reg  [      4:0] nf_count;
  wire [   NW-1:0] nf_leave = long_code ? nf_line[2*NW+:NW] : nf_line[14*NW+:NW];
  wire             nf_full = (nf_count >= (long_code ? 5'd3 : 5'd15));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nf_count <= 5'd0;
      nf_hist  <= {(NW + 4) {1'b0}};
      nf_two   <= {(NW + 1) {1'b0}};
    end else if (srst || !enable) begin
      nf_count <= 5'd0;
      nf_hist  <= {(NW + 4) {1'b0}};
      nf_two   <= {(NW + 1) {1'b0}};
    end else if (vld_h1 && edge_h1 && nsym != 5'd0) begin
      if (nf_count != 5'd31) nf_count <= nf_count + 1'b1;
      nf_hist <= nf_hist + {4'd0, nf_new} - (nf_full ? {4'd0, nf_leave} : {(NW + 4) {1'b0}});
      nf_two  <= {1'b0, nf_new} + ((nf_count != 5'd0) ? {1'b0, nf_line[0+:NW]} : {(NW + 1) {1'b0}});
    end
  end

  always @(posedge clk) begin
    if (vld_h1 && edge_h1 && nsym != 5'd0) nf_line <= {nf_line[0+:14*NW], nf_new};
  end

  // Rows hold 32 taps of one symbol, or 16 taps of both segments for long
  // codes. A row is written when the first block of the next row arrives.
  localparam UW = 4 * VW;
  wire [UW-1:0] unit_a0;
  wire [UW-1:0] unit_a1;
  wire [UW-1:0] unit_b0;
  wire [UW-1:0] unit_b1;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_unit
      assign unit_a0[t*VW+:VW] = val_h1[(2*t)*VW+:VW];
      assign unit_a1[t*VW+:VW] = val_h1[(2*t+1)*VW+:VW];
      assign unit_b0[t*VW+:VW] = val_h1[(2*(t+4))*VW+:VW];
      assign unit_b1[t*VW+:VW] = val_h1[(2*(t+4)+1)*VW+:VW];
    end
  endgenerate

  wire new_a = (block_a_h1 == 0);
  wire new_b = (block_b_h1 == 0) && !new_a;
  wire [3:0] slot_a = new_a ? wr_slot + 4'd1 : wr_slot;
  wire [3:0] slot_b = (new_a || new_b) ? wr_slot + 4'd1 : wr_slot;

  function [NPL_ACQ_ROW_AW-1:0] row_of;
    input [3:0] slot;
    input [NPL_TAP_W-3:0] block;
    input long_sel;
    begin
      if (long_sel) row_of = {slot[1:0], block[7:2]};
      else row_of = {slot, block[6:3]};
    end
  endfunction

  wire [NPL_ACQ_ROW_AW-1:0] row_a = row_of(slot_a, block_a_h1, long_code);
  wire [NPL_ACQ_ROW_AW-1:0] row_b = row_of(slot_b, block_b_h1, long_code);

  reg                       buf_vld;
  reg  [NPL_ACQ_ROW_AW-1:0] buf_row;
  reg  [ NPL_ACQ_ROW_W-1:0] buf_data;
  reg  [ NPL_ACQ_ROW_W-1:0] merged_a;
  reg  [ NPL_ACQ_ROW_W-1:0] merged_ab;
  reg  [ NPL_ACQ_ROW_W-1:0] fresh_b;

  function [NPL_ACQ_ROW_W-1:0] put;
    input [NPL_ACQ_ROW_W-1:0] row;
    input [NPL_TAP_W-3:0] block;
    input [UW-1:0] seg0;
    input [UW-1:0] seg1;
    input long_sel;
    begin
      put = row;
      if (long_sel) put[block[1:0]*2*UW+:2*UW] = {seg1, seg0};
      else put[block[2:0]*UW+:UW] = seg0;
    end
  endfunction

  always @* begin
    merged_a  = put(buf_data, block_a_h1, unit_a0, unit_a1, long_code);
    merged_ab = put(merged_a, block_b_h1, unit_b0, unit_b1, long_code);
    fresh_b   = put(buf_data, block_b_h1, unit_b0, unit_b1, long_code);
  end

  wire                      merge_a = buf_vld && (buf_row == row_a);
  wire                      same_ab = (row_b == row_a);

  reg                       wr_vld;
  reg  [NPL_ACQ_ROW_AW-1:0] wr_addr;
  reg  [ NPL_ACQ_ROW_W-1:0] wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_vld <= 1'b0;
      wr_vld  <= 1'b0;
      wr_slot <= 4'd0;
    end else if (srst || !enable) begin
      buf_vld <= 1'b0;
      wr_vld  <= 1'b0;
      wr_slot <= 4'd0;
    end else begin
      wr_vld <= 1'b0;
      if (vld_h1) begin
        if (new_a || new_b) wr_slot <= long_code ? {2'b00, slot_b[1:0]} : slot_b;
        buf_vld <= 1'b1;
        if (merge_a && same_ab) begin
          buf_row <= row_a;
        end else if (merge_a) begin
          wr_vld  <= 1'b1;
          buf_row <= row_b;
        end else if (same_ab) begin
          wr_vld  <= buf_vld;
          buf_row <= row_a;
        end else begin
          wr_vld  <= buf_vld;
          buf_row <= row_b;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (vld_h1) begin
      if (merge_a && same_ab) begin
        buf_data <= merged_ab;
      end else if (merge_a) begin
        wr_addr  <= buf_row;
        wr_data  <= merged_a;
        buf_data <= fresh_b;
      end else if (same_ab) begin
        wr_addr  <= buf_row;
        wr_data  <= buf_data;
        buf_data <= merged_ab;
      end else begin
        wr_addr  <= buf_row;
        wr_data  <= buf_data;
        buf_data <= fresh_b;
      end
    end
  end

  // single port: a pending row write always wins
  wire ram_rd = rd_req && !wr_vld;
  wire [NPL_ACQ_ROW_W-1:0] ram_rdata;
  reg rd_vld_r1;

  assign rd_gnt = ram_rd;

  npl_ram_sp #(
      .DEPTH (NPL_ACQ_ROWS),
      .WIDTH (NPL_ACQ_ROW_W),
      .MASK_W(1),
      .REQ_W (2)
  ) u_ram (
      .clk  (clk),
      .req  ({ram_rd, wr_vld}),
      .en   (wr_vld || ram_rd),
      .we   (wr_vld),
      .addr (wr_vld ? wr_addr : rd_addr),
      .wdata(wr_data),
      .wmask(1'b1),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_vld_r1 <= 1'b0;
      rd_vld <= 1'b0;
    end else if (srst) begin
      rd_vld_r1 <= 1'b0;
      rd_vld <= 1'b0;
    end else begin
      rd_vld_r1 <= ram_rd;
      rd_vld <= rd_vld_r1;
    end
  end

  always @(posedge clk) begin
    rd_data <= ram_rdata;
  end

endmodule
