module npl_acq_eval (
    clk,
    rst_n,
    srst,
    enable,
    period,
    long_code,
    win,
    nmin,
    dthr,
    cand_vld,
    cand_tap,
    cand_i,
    cand_q,
    rd_req,
    rd_addr,
    rd_gnt,
    rd_vld,
    rd_data,
    wr_slot,
    nsym,
    nf_sum,
    found,
    found_tap,
    found_bin,
    found_i,
    found_q,
    eval_done,
    best_energy
);

  `include "npl_defs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire enable;
  input wire [NPL_TAP_W:0] period;
  input wire long_code;
  input wire [2:0] win;
  input wire [NPL_ACQ_NMIN_W-1:0] nmin;
  input wire [NPL_ACQ_DTHR_W-1:0] dthr;
  input wire cand_vld;
  input wire [NPL_TAP_W-1:0] cand_tap;
  input wire [NPL_D_W-1:0] cand_i;
  input wire [NPL_D_W-1:0] cand_q;
  output reg rd_req;
  output reg [NPL_ACQ_ROW_AW-1:0] rd_addr;
  input wire rd_gnt;
  input wire rd_vld;
  input wire [NPL_ACQ_ROW_W-1:0] rd_data;
  input wire [3:0] wr_slot;
  input wire [4:0] nsym;
  input wire [NPL_ACQ_NF_W-1:0] nf_sum;
  output reg found;
  output reg [NPL_TAP_W-1:0] found_tap;
  output reg [NPL_BIN_W-1:0] found_bin;
  output reg [NPL_D_W-1:0] found_i;
  output reg [NPL_D_W-1:0] found_q;
  output reg eval_done;
  output reg [NPL_ACQ_EN_W-1:0] best_energy;

  localparam QW = NPL_ACQ_Q_W;
  localparam VW = 2 * QW;
  localparam SW = QW + 2;
  localparam NT = 16;
  localparam TW = 8;
  localparam PW = SW + TW + 1;
  localparam XW = PW + 4;
  localparam [4:0] LAST_BIN = 5'd31;

  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_SETUP = 2'd1;
  localparam [1:0] R_READ = 2'd2;
  localparam [1:0] R_HAND = 2'd3;

  // candidate window
  reg dft_busy;
  reg [NPL_TAP_W+1:0] count;
  reg [NPL_ACQ_DTHR_W-1:0] dthr_r;
  reg [1:0] rstate;
  reg [NPL_TAP_W-1:0] c_tap;
  reg [NPL_D_W-1:0] c_i;
  reg [NPL_D_W-1:0] c_q;
  reg [3:0] c_slot;
  reg [4:0] c_avail;
  reg [4*NPL_TAP_W-1:0] w_tap;
  reg [3:0] w_on;
  reg [5:0] row_first;
  reg [5:0] row_last;

  wire [3:0] win_mask = (win == 3'd1) ? 4'b0001 : (win == 3'd2) ? 4'b0011 : (win == 3'd3) ? 4'b0111 : 4'b1111;
  wire [4:0] depth = long_code ? 5'd3 : 5'd15;
  wire [4:0] done_sym = (nsym == 0) ? 5'd0 : nsym - 1'b1;
  wire start_ok = cand_vld && enable && (rstate == R_IDLE) && (done_sym >= nmin) && (done_sym != 0);

  function [5:0] row_sel;
    input [NPL_TAP_W-1:0] tap;
    input long_sel;
    begin
      row_sel = long_sel ? tap[9:4] : {1'b0, tap[9:5]};
    end
  endfunction

  reg [NPL_TAP_W:0] tap_sum;
  reg [4*NPL_TAP_W-1:0] w_tap_next;
  integer w;

  always @* begin
    for (w = 0; w < 4; w = w + 1) begin
      tap_sum = {1'b0, cand_tap} + w[NPL_TAP_W:0];
      if (tap_sum >= period) tap_sum = tap_sum - period;
      w_tap_next[w*NPL_TAP_W+:NPL_TAP_W] = tap_sum[NPL_TAP_W-1:0];
    end
  end

  // read sequence, oldest slot first
  reg  [               4:0] r_age;
  reg                       r_second;
  wire                      two_rows = (row_first != row_last);
  wire [               3:0] r_slot = c_slot + 4'd1 + r_age[3:0];
  wire [               5:0] r_row = r_second ? row_last : row_first;
  wire [NPL_ACQ_ROW_AW-1:0] r_addr = long_code ? {r_slot[1:0], r_row} : {r_slot, r_row[3:0]};
  wire                      r_last = (r_age == depth - 1'b1) && (r_second || !two_rows);
  reg  [               4:0] pend;
  reg  [               5:0] tag_p1;
  reg  [               5:0] tag_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rstate <= R_IDLE;
      rd_req <= 1'b0;
      r_age <= 5'd0;
      r_second <= 1'b0;
      pend <= 5'd0;
    end else if (srst || !enable) begin
      rstate <= R_IDLE;
      rd_req <= 1'b0;
      r_age <= 5'd0;
      r_second <= 1'b0;
      pend <= 5'd0;
    end else begin
      pend <= pend + (rd_req && rd_gnt) - rd_vld;
      case (rstate)
        R_IDLE: begin
          if (start_ok) rstate <= R_SETUP;
        end
        R_SETUP: begin
          rstate <= R_READ;
          rd_req <= 1'b1;
          r_age <= 5'd0;
          r_second <= 1'b0;
        end
        R_READ: begin
          if (rd_req && rd_gnt) begin
            if (r_last) begin
              rd_req <= 1'b0;
            end else if (two_rows && !r_second) begin
              r_second <= 1'b1;
            end else begin
              r_second <= 1'b0;
              r_age <= r_age + 1'b1;
            end
          end
          if (!rd_req && pend == 0) rstate <= R_HAND;
        end
        default: begin
          if (!dft_busy) rstate <= R_IDLE;
        end
      endcase
    end
  end

  always @* begin
    rd_addr = r_addr;
  end

  always @(posedge clk) begin
    if (start_ok) begin
      c_tap <= cand_tap;
      c_i <= cand_i;
      c_q <= cand_q;
      c_slot <= wr_slot;
      c_avail <= (done_sym > depth) ? depth : done_sym;
      w_on <= win_mask;
      w_tap <= w_tap_next;
    end
    if (rstate == R_SETUP) begin
      row_first <= row_sel(w_tap[0+:NPL_TAP_W], long_code);
      row_last <= row_sel(
          w_tap[(win_mask[3]?3 : win_mask[2]?2 : win_mask[1]?1 : 0)*NPL_TAP_W+:NPL_TAP_W], long_code
      );
    end
    tag_p1 <= {r_second, r_age};
    tag_p2 <= tag_p1;
  end

  // sum the window taps of each returned row
  reg [2*NT*SW-1:0] vbuf;
  reg [SW-1:0] add0_i;
  reg [SW-1:0] add0_q;
  reg [SW-1:0] add1_i;
  reg [SW-1:0] add1_q;
  reg [NPL_TAP_W-1:0] tw;
  reg [4:0] idx0;
  reg [4:0] idx1;
  reg [VW-1:0] x0;
  reg [VW-1:0] x1;
  wire [5:0] tag_row = tag_p2[5] ? row_last : row_first;
  wire [4:0] tag_age = tag_p2[4:0];
  wire tag_live = (tag_age >= depth - c_avail);

  always @* begin
    add0_i = {SW{1'b0}};
    add0_q = {SW{1'b0}};
    add1_i = {SW{1'b0}};
    add1_q = {SW{1'b0}};
    for (w = 0; w < 4; w = w + 1) begin
      tw   = w_tap[w*NPL_TAP_W+:NPL_TAP_W];
      idx0 = long_code ? {tw[3:2], 1'b0, tw[1:0]} : tw[4:0];
      idx1 = {tw[3:2], 1'b1, tw[1:0]};
      x0   = rd_data[idx0*VW+:VW];
      x1   = rd_data[idx1*VW+:VW];
      if (w_on[w] && row_sel(tw, long_code) == tag_row) begin
        add0_i = add0_i + {{2{x0[QW-1]}}, x0[QW-1:0]};
        add0_q = add0_q + {{2{x0[VW-1]}}, x0[VW-1:QW]};
        add1_i = add1_i + {{2{x1[QW-1]}}, x1[QW-1:0]};
        add1_q = add1_q + {{2{x1[VW-1]}}, x1[VW-1:QW]};
      end
    end
  end

  wire [3:0] n0 = long_code ? {tag_age[2:0], 1'b0} : tag_age[3:0];
  wire [3:0] n1 = {tag_age[2:0], 1'b1};

  always @(posedge clk) begin
    if (rstate == R_SETUP) begin
      vbuf <= {2 * NT * SW{1'b0}};
    end else if (rd_vld && tag_live) begin
      vbuf[(2*n0)*SW+:SW]   <= vbuf[(2*n0)*SW+:SW] + add0_i;
      vbuf[(2*n0+1)*SW+:SW] <= vbuf[(2*n0+1)*SW+:SW] + add0_q;
      if (long_code) begin
        vbuf[(2*n1)*SW+:SW]   <= vbuf[(2*n1)*SW+:SW] + add1_i;
        vbuf[(2*n1+1)*SW+:SW] <= vbuf[(2*n1+1)*SW+:SW] + add1_q;
      end
    end
  end

  // 32-bin dft, one bin a cycle
  function [TW-1:0] cos_tab;
    input [3:0] k;
    begin
      case (k)
        4'd0: cos_tab = 8'd127;
        4'd1: cos_tab = 8'd125;
        4'd2: cos_tab = 8'd117;
        4'd3: cos_tab = 8'd106;
        4'd4: cos_tab = 8'd90;
        4'd5: cos_tab = 8'd71;
        4'd6: cos_tab = 8'd49;
        4'd7: cos_tab = 8'd25;
        default: cos_tab = 8'd0;
      endcase
    end
  endfunction

  function [TW-1:0] cosine;
    input [4:0] k;
    begin
      case (k[4:3])
        2'd0: cosine = cos_tab({1'b0, k[2:0]});
        2'd1: cosine = -cos_tab(4'd8 -{1'b0, k[2:0]});
        2'd2: cosine = -cos_tab({1'b0, k[2:0]});
        default: cosine = cos_tab(4'd8 - {1'b0, k[2:0]});
      endcase
    end
  endfunction

  reg                     dft_run;
  reg  [             4:0] bin;
  reg  [     2*NT*SW-1:0] dft_v;
  reg  [             4:0] dft_avail;
  reg  [   NPL_TAP_W-1:0] dft_tap;
  reg  [     NPL_D_W-1:0] dft_i;
  reg  [     NPL_D_W-1:0] dft_q;
  reg  [NPL_ACQ_NF_W-1:0] dft_nf;

  wire                    dft_load = (rstate == R_HAND) && !dft_busy;
  reg  [             7:0] tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_busy <= 1'b0;
      dft_run <= 1'b0;
      bin <= 5'd0;
      tail <= 8'd0;
    end else if (srst || !enable) begin
      dft_busy <= 1'b0;
      dft_run <= 1'b0;
      bin <= 5'd0;
      tail <= 8'd0;
    end else if (dft_load) begin
      dft_busy <= 1'b1;
      dft_run <= 1'b1;
      bin <= 5'd0;
      tail <= 8'd0;
    end else if (dft_run) begin
      bin <= bin + 1'b1;
      if (bin == LAST_BIN) dft_run <= 1'b0;
    end else if (dft_busy) begin
      tail <= tail + 1'b1;
      if (tail == 8'd11) dft_busy <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dft_load) begin
      dft_v <= vbuf;
      dft_avail <= long_code ? {c_avail[3:0], 1'b0} : c_avail;
      dft_tap <= c_tap;
      dft_i <= c_i;
      dft_q <= c_q;
      dft_nf <= nf_sum;
    end
  end

  // products
  reg  [NT*2*PW-1:0] prod_d1;
  wire [NT*2*PW-1:0] prod;

  genvar gn;
  generate
    for (gn = 0; gn < NT; gn = gn + 1) begin : g_prod
      localparam [4:0] IDX = gn;
      wire [4:0] kk = bin * IDX;
      wire signed [TW-1:0] cv = cosine(kk);
      wire signed [TW-1:0] sv = cosine(kk - 5'd8);
      wire signed [SW-1:0] vr = dft_v[(2*gn)*SW+:SW];
      wire signed [SW-1:0] vi = dft_v[(2*gn+1)*SW+:SW];
      assign prod[(2*gn)*PW+:PW]   = vr * cv + vi * sv;
      assign prod[(2*gn+1)*PW+:PW] = vi * cv - vr * sv;
    end
  endgenerate

  always @(posedge clk) begin
    prod_d1 <= prod;
  end

  // adder tree, two levels a stage
  reg [4*2*(PW+2)-1:0] part;
  reg [4*2*(PW+2)-1:0] part_d2;
  reg [2*XW-1:0] x_d3;
  reg [XW-1:0] tot_r;
  reg [XW-1:0] tot_i;
  integer g;
  integer n;

  always @* begin
    for (g = 0; g < 4; g = g + 1) begin
      part[(2*g)*(PW+2)+:PW+2]   = {(PW + 2) {1'b0}};
      part[(2*g+1)*(PW+2)+:PW+2] = {(PW + 2) {1'b0}};
      for (n = 0; n < 4; n = n + 1) begin
        part[(2*g)*(PW+2)+:PW+2] = part[(2*g)*(PW+2)+:PW+2] +
            {{2{prod_d1[(2*(4*g+n))*PW+PW-1]}}, prod_d1[(2*(4*g+n))*PW+:PW]};
        part[(2*g+1)*(PW+2)+:PW+2] = part[(2*g+1)*(PW+2)+:PW+2] +
            {{2{prod_d1[(2*(4*g+n)+1)*PW+PW-1]}}, prod_d1[(2*(4*g+n)+1)*PW+:PW]};
      end
    end
    tot_r = {XW{1'b0}};
    tot_i = {XW{1'b0}};
    for (g = 0; g < 4; g = g + 1) begin
      tot_r = tot_r + {{2{part_d2[(2*g)*(PW+2)+PW+1]}}, part_d2[(2*g)*(PW+2)+:PW+2]};
      tot_i = tot_i + {{2{part_d2[(2*g+1)*(PW+2)+PW+1]}}, part_d2[(2*g+1)*(PW+2)+:PW+2]};
    end
  end

  always @(posedge clk) begin
    part_d2 <= part;
    x_d3 <= {tot_i, tot_r};
  end

  // energy and best bin
  reg [2*XW-1:0] sq_r_d4;
  reg [2*XW-1:0] sq_i_d4;
  reg [NPL_ACQ_EN_W-1:0] en_d5;
  wire signed [XW-1:0] xr = x_d3[XW-1:0];
  wire signed [XW-1:0] xi = x_d3[2*XW-1:XW];

  wire [2*XW:0] en_sum = {1'b0, sq_r_d4} + {1'b0, sq_i_d4};

  always @(posedge clk) begin
    sq_r_d4 <= xr * xr;
    sq_i_d4 <= xi * xi;
    en_d5   <= en_sum[NPL_ACQ_EN_W-1:0];
  end

  reg [5:0] vpipe;
  reg [5*5-1:0] bpipe;
  reg [NPL_ACQ_EN_W-1:0] best_en;
  reg [4:0] best_bin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vpipe <= 6'd0;
    end else if (srst || !enable) begin
      vpipe <= 6'd0;
    end else begin
      vpipe <= {vpipe[4:0], dft_run};
    end
  end

  always @(posedge clk) begin
    bpipe <= {bpipe[19:0], bin};
    if (dft_load) begin
      best_en  <= {NPL_ACQ_EN_W{1'b0}};
      best_bin <= 5'd0;
    end else if (vpipe[4] && (bpipe[24:20] == 5'd0 || en_d5 > best_en)) begin
      best_en  <= en_d5;
      best_bin <= bpipe[24:20];
    end
  end

  // threshold: best * count * 16 > dthr * n * win * 127^2 * nf
  reg [NPL_ACQ_NF_W+NPL_ACQ_DTHR_W-1:0] rhs1;
  reg [NPL_ACQ_NF_W+NPL_ACQ_DTHR_W+6-1:0] rhs2;
  reg [NPL_ACQ_NF_W+NPL_ACQ_DTHR_W+6+14-1:0] rhs3;
  localparam LW = NPL_ACQ_EN_W + NPL_TAP_W + 2 + 4;
  reg [NPL_ACQ_EN_W+6-1:0] lhs_lo;
  reg [NPL_ACQ_EN_W+6-1:0] lhs_hi;
  wire [NPL_ACQ_EN_W+NPL_TAP_W+2-1:0] lhs_prod = {lhs_hi, 6'd0} + {6'd0, lhs_lo};
  wire [5:0] win_taps = w_on[3] ? 6'd4 : w_on[2] ? 6'd3 : w_on[1] ? 6'd2 : 6'd1;
  wire [5:0] nwin = {1'b0, dft_avail} * win_taps;
  localparam [13:0] TWIDDLE_GAIN = 14'd16129;

  // static settings, registered to keep them off the multiplier paths
  always @(posedge clk) begin
    count  <= long_code ? {period, 1'b0} : {1'b0, period};
    dthr_r <= dthr;
  end

  always @(posedge clk) begin
    rhs1   <= dft_nf * dthr_r;
    rhs2   <= rhs1 * nwin;
    rhs3   <= rhs2 * TWIDDLE_GAIN;
    lhs_lo <= best_en * count[5:0];
    lhs_hi <= best_en * count[11:6];
  end

  wire last_bin = vpipe[5] && !vpipe[4];
  reg  judge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge <= 1'b0;
      found <= 1'b0;
      eval_done <= 1'b0;
    end else if (srst || !enable) begin
      judge <= 1'b0;
      found <= 1'b0;
      eval_done <= 1'b0;
    end else begin
      judge <= last_bin;
      eval_done <= judge;
      found <= judge && ({lhs_prod, 4'd0} > {{(LW - NPL_ACQ_NF_W - NPL_ACQ_DTHR_W - 20) {1'b0}}, rhs3});
    end
  end

  always @(posedge clk) begin
    if (judge) begin
      found_tap <= dft_tap;
      found_bin <= best_bin;
      found_i <= dft_i;
      found_q <= dft_q;
      best_energy <= best_en;
    end
  end

endmodule
