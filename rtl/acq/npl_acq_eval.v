module npl_acq_eval (
    clk,
    rst_n,
    srst,
    enable,
    period,
    long_code,
    short_code,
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
    nf_hist,
    nf_two,
    found,
    found_strong,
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
  input wire short_code;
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
  input wire [NPL_ACQ_NF_W+3:0] nf_hist;
  input wire [NPL_ACQ_NF_W:0] nf_two;
  output reg found;
  output reg found_strong;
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
  localparam FW = NPL_ACQ_NF_W + 4;
  localparam OWN_W = 15;

  // the strong test runs from this many stored symbols on, at 16 times the threshold
  localparam [4:0] STRONG_MIN = 5'd2;

  // before NMIN the length-31 code reads this many stored symbols for its early strong test
  localparam [4:0] EARLY_DEPTH = 5'd2;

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
  reg [NPL_ACQ_NF_W+3:0] c_nf;
  reg [4*NPL_TAP_W-1:0] w_tap;
  reg [3:0] w_on;
  reg [5:0] row_first;
  reg [5:0] row_last;

  wire [3:0] win_mask = (win == 3'd1) ? 4'b0001 : (win == 3'd2) ? 4'b0011 : (win == 3'd3) ? 4'b0111 : 4'b1111;
  wire [4:0] depth = long_code ? 5'd3 : 5'd15;
  wire [4:0] done_sym = (nsym == 0) ? 5'd0 : nsym - 1'b1;

  // Before NMIN a length-31 candidate is evaluated only when its window lies within one tap of the
  // window of the candidate before, which every candidate updates.
  reg last_vld;
  reg [NPL_TAP_W-1:0] last_tap;
  wire [NPL_TAP_W:0] tap_step = {1'b0, cand_tap} - {1'b0, last_tap};
  wire near = last_vld && ((tap_step == 0) || (tap_step == 1) || (tap_step == {(NPL_TAP_W + 1) {1'b1}}) ||
                           (tap_step == period - 1'b1) || (tap_step == ~period + 11'd2));
  wire early = short_code && (done_sym < nmin);
  wire start_ok = cand_vld && enable && (rstate == R_IDLE) && ((done_sym >= nmin) || (done_sym >= STRONG_MIN)) &&
                  (done_sym != 0) && (near || !early);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_vld <= 1'b0;
    end else if (srst || !enable) begin
      last_vld <= 1'b0;
    end else if (cand_vld) begin
      last_vld <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cand_vld) last_tap <= cand_tap;
  end

  reg c_normal;
  reg c_strong;
  reg c_early;
  reg [15:0] c_values;

  function [7:0] energy;
    input [VW-1:0] x;
    reg signed [QW-1:0] a;
    reg signed [QW-1:0] b;
    begin
      a = x[QW-1:0];
      b = x[VW-1:QW];
      energy = a * a + b * b;
    end
  endfunction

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

  // read sequence, oldest stored symbol first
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
          r_age <= depth - c_avail;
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
      c_avail <= early ? ((done_sym > EARLY_DEPTH) ? EARLY_DEPTH : done_sym) : (done_sym > depth) ? depth : done_sym;
      c_normal <= done_sym >= nmin;
      c_strong <= (done_sym >= STRONG_MIN) && !early;
      c_early <= early;
      c_nf <= early ? {3'd0, nf_two} : nf_hist;
      w_on <= win_mask;
      w_tap <= w_tap_next;
    end
    if (rstate == R_SETUP) begin
      c_values  <= {11'd0, c_avail} * {5'd0, period};
      row_first <= row_sel(w_tap[0+:NPL_TAP_W], long_code);
      row_last <= row_sel(
          w_tap[(win_mask[3]?3 : win_mask[2]?2 : win_mask[1]?1 : 0)*NPL_TAP_W+:NPL_TAP_W], long_code
      );
    end
    tag_p1 <= {r_second, r_age};
    tag_p2 <= tag_p1;
  end

  // sum the window taps of each returned row, the lead tap apart from the others
  reg [2*NT*SW-1:0] lead_buf;
  reg [2*NT*SW-1:0] rest_buf;
  reg [4*SW-1:0] add_lead;
  reg [4*SW-1:0] add_rest;
  reg [4*SW-1:0] x_ext;
  reg [OWN_W-1:0] add_own;
  reg [NPL_TAP_W-1:0] tw;
  reg [4:0] idx0;
  reg [4:0] idx1;
  reg [VW-1:0] x0;
  reg [VW-1:0] x1;
  wire [5:0] tag_row = tag_p2[5] ? row_last : row_first;
  wire [4:0] tag_age = tag_p2[4:0];
  wire tag_live = (tag_age >= depth - c_avail);

  always @* begin
    add_lead = {4 * SW{1'b0}};
    add_rest = {4 * SW{1'b0}};
    add_own  = {OWN_W{1'b0}};
    for (w = 0; w < 4; w = w + 1) begin
      tw    = w_tap[w*NPL_TAP_W+:NPL_TAP_W];
      idx0  = long_code ? {tw[3:2], 1'b0, tw[1:0]} : tw[4:0];
      idx1  = {tw[3:2], 1'b1, tw[1:0]};
      x0    = rd_data[idx0*VW+:VW];
      x1    = rd_data[idx1*VW+:VW];
      x_ext = {
        {{2{x1[VW-1]}}, x1[VW-1:QW]},
        {{2{x1[QW-1]}}, x1[QW-1:0]},
        {{2{x0[VW-1]}}, x0[VW-1:QW]},
        {{2{x0[QW-1]}}, x0[QW-1:0]}
      };
      if (w_on[w] && row_sel(tw, long_code) == tag_row) begin
        add_own = add_own + {{(OWN_W - 8) {1'b0}}, energy(x0)} +
            (long_code ? {{(OWN_W - 8) {1'b0}}, energy(x1)} : {OWN_W{1'b0}});
        if (w == 0) add_lead = x_ext;
        else begin
          add_rest[0*SW+:SW] = add_rest[0*SW+:SW] + x_ext[0*SW+:SW];
          add_rest[1*SW+:SW] = add_rest[1*SW+:SW] + x_ext[1*SW+:SW];
          add_rest[2*SW+:SW] = add_rest[2*SW+:SW] + x_ext[2*SW+:SW];
          add_rest[3*SW+:SW] = add_rest[3*SW+:SW] + x_ext[3*SW+:SW];
        end
      end
    end
  end

  wire [3:0] n0 = long_code ? {tag_age[2:0], 1'b0} : tag_age[3:0];
  wire [3:0] n1 = {tag_age[2:0], 1'b1};

  reg [OWN_W-1:0] own_en;

  always @(posedge clk) begin
    if (rstate == R_SETUP) begin
      own_en <= {OWN_W{1'b0}};
    end else if (rd_vld && tag_live) begin
      own_en <= own_en + add_own;
    end
  end

  always @(posedge clk) begin
    if (rstate == R_SETUP) begin
      lead_buf <= {2 * NT * SW{1'b0}};
      rest_buf <= {2 * NT * SW{1'b0}};
    end else if (rd_vld && tag_live) begin
      lead_buf[(2*n0)*SW+:SW] <= lead_buf[(2*n0)*SW+:SW] + add_lead[0*SW+:SW];
      lead_buf[(2*n0+1)*SW+:SW] <= lead_buf[(2*n0+1)*SW+:SW] + add_lead[1*SW+:SW];
      rest_buf[(2*n0)*SW+:SW] <= rest_buf[(2*n0)*SW+:SW] + add_rest[0*SW+:SW];
      rest_buf[(2*n0+1)*SW+:SW] <= rest_buf[(2*n0+1)*SW+:SW] + add_rest[1*SW+:SW];
      if (long_code) begin
        lead_buf[(2*n1)*SW+:SW] <= lead_buf[(2*n1)*SW+:SW] + add_lead[2*SW+:SW];
        lead_buf[(2*n1+1)*SW+:SW] <= lead_buf[(2*n1+1)*SW+:SW] + add_lead[3*SW+:SW];
        rest_buf[(2*n1)*SW+:SW] <= rest_buf[(2*n1)*SW+:SW] + add_rest[2*SW+:SW];
        rest_buf[(2*n1+1)*SW+:SW] <= rest_buf[(2*n1+1)*SW+:SW] + add_rest[3*SW+:SW];
      end
    end
  end

  // 32-bin dft, one bin a cycle, then the half bins on either side of the best one
  function [TW-1:0] cos_tab;
    input [4:0] k;
    begin
      case (k)
        5'd0: cos_tab = 8'd127;
        5'd1: cos_tab = 8'd126;
        5'd2: cos_tab = 8'd125;
        5'd3: cos_tab = 8'd122;
        5'd4: cos_tab = 8'd117;
        5'd5: cos_tab = 8'd112;
        5'd6: cos_tab = 8'd106;
        5'd7: cos_tab = 8'd98;
        5'd8: cos_tab = 8'd90;
        5'd9: cos_tab = 8'd81;
        5'd10: cos_tab = 8'd71;
        5'd11: cos_tab = 8'd60;
        5'd12: cos_tab = 8'd49;
        5'd13: cos_tab = 8'd37;
        5'd14: cos_tab = 8'd25;
        5'd15: cos_tab = 8'd12;
        default: cos_tab = 8'd0;
      endcase
    end
  endfunction

  function [TW-1:0] cosine;
    input [5:0] k;
    begin
      case (k[5:4])
        2'd0: cosine = cos_tab({1'b0, k[3:0]});
        2'd1: cosine = -cos_tab(5'd16 - {1'b0, k[3:0]});
        2'd2: cosine = -cos_tab({1'b0, k[3:0]});
        default: cosine = cos_tab(5'd16 - {1'b0, k[3:0]});
      endcase
    end
  endfunction

  // At P = 124 and 248 the bins are those about bin 0 that the offset range reaches. The half
  // bins wait for the best bin to leave the pipeline.
  reg [5:0] main_steps;
  reg [4:0] first_bin;
  reg [5:0] half_step;
  reg [5:0] judge_step;
  reg [5:0] last_step;

  always @(posedge clk) begin
    if (period == 11'd124) begin
      main_steps <= 6'd13;
      first_bin  <= 5'd26;
    end else if (period == 11'd248) begin
      main_steps <= 6'd23;
      first_bin  <= 5'd21;
    end else begin
      main_steps <= 6'd32;
      first_bin  <= 5'd0;
    end
    half_step  <= main_steps + 6'd8;
    judge_step <= main_steps + 6'd18;
    last_step  <= main_steps + 6'd19;
  end

  reg  [             5:0] step;
  reg  [     2*NT*SW-1:0] dft_lead;
  reg  [     2*NT*SW-1:0] dft_rest;
  reg  [   NPL_TAP_W-1:0] dft_tap;
  reg  [     NPL_D_W-1:0] dft_i;
  reg  [     NPL_D_W-1:0] dft_q;
  reg  [        FW-1:0] dft_nf;
  reg                     dft_pair;
  reg                     dft_normal;
  reg                     dft_strong;
  reg                     dft_early;
  reg  [       OWN_W-1:0] dft_own;
  reg  [        FW-1:0] dft_nf_strong;
  reg  [             4:0] best_bin;

  wire                    dft_load = (rstate == R_HAND) && !dft_busy;
  wire [        FW-1:0] floor_excl = c_nf - {{(FW - OWN_W) {1'b0}}, own_en};
  wire [        FW-1:0] floor_least = {{(FW - 17) {1'b0}}, c_values, 1'b0};

  // The strong floor is at least P / 2, so that a lone stored value cannot pass.
  wire [        FW-1:0] floor_strong = {{(FW - NPL_TAP_W) {1'b0}}, period[NPL_TAP_W:1]};
  wire                    issue_main = dft_busy && (step < main_steps);
  wire                    half_low = dft_busy && (step == half_step);
  wire                    issue_half = half_low || (dft_busy && (step == half_step + 6'd1));
  wire [             4:0] main_bin = first_bin + step[4:0];
  wire [             5:0] freq = issue_half ? {best_bin, 1'b0} + (half_low ? 6'd63 : 6'd1) : {main_bin, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_busy <= 1'b0;
      step <= 6'd0;
    end else if (srst || !enable) begin
      dft_busy <= 1'b0;
      step <= 6'd0;
    end else if (dft_load) begin
      dft_busy <= 1'b1;
      step <= 6'd0;
    end else if (dft_busy) begin
      step <= step + 1'b1;
      if (step == last_step) dft_busy <= 1'b0;
    end
  end

  // bin of each step, registered ahead of the products
  reg       issue_s;
  reg       half_s;
  reg       first_s;
  reg [5:0] freq_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s <= 1'b0;
    end else if (srst || !enable) begin
      issue_s <= 1'b0;
    end else begin
      issue_s <= issue_main || issue_half;
    end
  end

  always @(posedge clk) begin
    half_s  <= issue_half;
    first_s <= issue_main && (step == 6'd0);
    freq_s  <= freq;
  end

  always @(posedge clk) begin
    if (dft_load) begin
      dft_lead <= lead_buf;
      dft_rest <= rest_buf;
      dft_tap <= c_tap;
      dft_i <= c_i;
      dft_q <= c_q;
      dft_nf <= (floor_excl > floor_least) ? floor_excl : floor_least;
      dft_nf_strong <= (floor_excl > floor_strong) ? floor_excl : floor_strong;
      dft_pair <= (w_on == 4'b0011);
      dft_normal <= c_normal;
      dft_strong <= c_strong;
      dft_early <= c_early;
      dft_own <= own_en;
    end
  end

  // products of the lead tap and of the rest
  reg  [NT*4*PW-1:0] prod_d1;
  wire [NT*4*PW-1:0] prod;

  genvar gn;
  generate
    for (gn = 0; gn < NT; gn = gn + 1) begin : g_prod
      localparam [5:0] IDX = gn;
      wire [5:0] kk = freq_s * IDX;
      wire signed [TW-1:0] cv = cosine(kk);
      wire signed [TW-1:0] sv = cosine(kk - 6'd16);
      wire signed [SW-1:0] lr = dft_lead[(2*gn)*SW+:SW];
      wire signed [SW-1:0] li = dft_lead[(2*gn+1)*SW+:SW];
      wire signed [SW-1:0] rr = dft_rest[(2*gn)*SW+:SW];
      wire signed [SW-1:0] ri = dft_rest[(2*gn+1)*SW+:SW];
      assign prod[(4*gn)*PW+:PW]   = lr * cv + li * sv;
      assign prod[(4*gn+1)*PW+:PW] = li * cv - lr * sv;
      assign prod[(4*gn+2)*PW+:PW] = rr * cv + ri * sv;
      assign prod[(4*gn+3)*PW+:PW] = ri * cv - rr * sv;
    end
  endgenerate

  always @(posedge clk) begin
    prod_d1 <= prod;
  end

  // adder trees, two levels a stage
  reg [4*4*(PW+2)-1:0] part;
  reg [4*4*(PW+2)-1:0] part_d2;
  reg [4*XW-1:0] tot;
  reg [4*XW-1:0] x_d3;
  integer g;
  integer n;
  integer c;

  always @* begin
    for (g = 0; g < 4; g = g + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        part[(4*g+c)*(PW+2)+:PW+2] = {(PW + 2) {1'b0}};
        for (n = 0; n < 4; n = n + 1) begin
          part[(4*g+c)*(PW+2)+:PW+2] = part[(4*g+c)*(PW+2)+:PW+2] +
              {{2{prod_d1[(4*(4*g+n)+c)*PW+PW-1]}}, prod_d1[(4*(4*g+n)+c)*PW+:PW]};
        end
      end
    end
    for (c = 0; c < 4; c = c + 1) begin
      tot[c*XW+:XW] = {XW{1'b0}};
      for (g = 0; g < 4; g = g + 1) begin
        tot[c*XW+:XW] = tot[c*XW+:XW] + {{2{part_d2[(4*g+c)*(PW+2)+PW+1]}}, part_d2[(4*g+c)*(PW+2)+:PW+2]};
      end
    end
  end

  always @(posedge clk) begin
    part_d2 <= part;
    x_d3 <= tot;
  end

  // lead, rest and the whole window
  localparam YW = XW + 1;
  reg [6*YW-1:0] y_d4;
  wire signed [YW-1:0] lead_r = {x_d3[0*XW+XW-1], x_d3[0*XW+:XW]};
  wire signed [YW-1:0] lead_i = {x_d3[1*XW+XW-1], x_d3[1*XW+:XW]};
  wire signed [YW-1:0] rest_r = {x_d3[2*XW+XW-1], x_d3[2*XW+:XW]};
  wire signed [YW-1:0] rest_i = {x_d3[3*XW+XW-1], x_d3[3*XW+:XW]};

  always @(posedge clk) begin
    y_d4 <= {rest_i + lead_i, rest_r + lead_r, rest_i, rest_r, lead_i, lead_r};
  end

  // energies
  reg [6*2*YW-1:0] sq;
  reg [6*2*YW-1:0] sq_d5;
  reg [3*(2*YW+1)-1:0] en_sum;
  reg [NPL_ACQ_EN_W-2:0] en_lead;
  reg [NPL_ACQ_EN_W-2:0] en_rest;
  reg [NPL_ACQ_EN_W-1:0] en_pair;
  reg signed [YW-1:0] y;

  always @* begin
    for (c = 0; c < 6; c = c + 1) begin
      y = y_d4[c*YW+:YW];
      sq[c*2*YW+:2*YW] = y * y;
    end
    for (c = 0; c < 3; c = c + 1) begin
      en_sum[c*(2*YW+1)+:2*YW+1] = {1'b0, sq_d5[(2*c)*2*YW+:2*YW]} + {1'b0, sq_d5[(2*c+1)*2*YW+:2*YW]};
    end
  end

  always @(posedge clk) begin
    sq_d5   <= sq;
    en_lead <= en_sum[0*(2*YW+1)+:NPL_ACQ_EN_W-1];
    en_rest <= en_sum[1*(2*YW+1)+:NPL_ACQ_EN_W-1];
    en_pair <= en_sum[2*(2*YW+1)+:NPL_ACQ_EN_W];
  end

  // With a two-tap window each tap alone, at twice its energy, competes with the pair.
  wire [NPL_ACQ_EN_W-1:0] en_lead2 = {en_lead, 1'b0};
  wire [NPL_ACQ_EN_W-1:0] en_rest2 = {en_rest, 1'b0};
  wire [NPL_ACQ_EN_W-1:0] en_side = (en_lead2 > en_rest2) ? en_lead2 : en_rest2;
  reg [NPL_ACQ_EN_W-1:0] en_d7;

  always @(posedge clk) begin
    en_d7 <= (dft_pair && en_side > en_pair) ? en_side : en_pair;
  end

  // best bin of the 32, best energy of all steps
  reg [6:0] vpipe;
  reg [6:0] hpipe;
  reg [6:0] fpipe;
  reg [7*5-1:0] bpipe;
  reg [NPL_ACQ_EN_W-1:0] best_en;
  wire [4:0] en_bin = bpipe[6*5+:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vpipe <= 7'd0;
    end else if (srst || !enable) begin
      vpipe <= 7'd0;
    end else begin
      vpipe <= {vpipe[5:0], issue_s};
    end
  end

  always @(posedge clk) begin
    hpipe <= {hpipe[5:0], half_s};
    fpipe <= {fpipe[5:0], first_s};
    bpipe <= {bpipe[0+:6*5], freq_s[5:1]};
    if (dft_load) begin
      best_en  <= {NPL_ACQ_EN_W{1'b0}};
      best_bin <= 5'd0;
    end else if (vpipe[6] && !hpipe[6] && (fpipe[6] || en_d7 > best_en)) begin
      best_en  <= en_d7;
      best_bin <= en_bin;
    end else if (vpipe[6] && hpipe[6] && en_d7 > best_en) begin
      best_en <= en_d7;
    end
  end

  // threshold: best * (P - W) * 16 > dthr * W * 127^2 * floor, the floor summed over the
  // symbols read without the window's own values
  reg [FW+NPL_ACQ_DTHR_W-1:0] rhs1;
  reg [FW+NPL_ACQ_DTHR_W+3-1:0] rhs2;
  reg [FW+NPL_ACQ_DTHR_W+3+14-1:0] rhs3;
  reg [FW+NPL_ACQ_DTHR_W-1:0] rhs1_strong;
  reg [FW+NPL_ACQ_DTHR_W+3-1:0] rhs2_strong;
  reg [FW+NPL_ACQ_DTHR_W+3+14-1:0] rhs3_strong;
  localparam LW = NPL_ACQ_EN_W + NPL_TAP_W + 2 + 4;
  reg [NPL_ACQ_EN_W+6-1:0] lhs_lo;
  reg [NPL_ACQ_EN_W+6-1:0] lhs_hi;
  wire [NPL_ACQ_EN_W+NPL_TAP_W+2-1:0] lhs_prod = {lhs_hi, 6'd0} + {6'd0, lhs_lo};
  wire [2:0] win_taps = w_on[3] ? 3'd4 : w_on[2] ? 3'd3 : w_on[1] ? 3'd2 : 3'd1;
  localparam [13:0] TWIDDLE_GAIN = 14'd16129;

  // static settings, registered to keep them off the multiplier paths
  always @(posedge clk) begin
    count  <= {1'b0, period} - {9'd0, win_taps};
    dthr_r <= dthr;
  end

  always @(posedge clk) begin
    rhs1        <= dft_nf * dthr_r;
    rhs2        <= rhs1 * win_taps;
    rhs3        <= rhs2 * TWIDDLE_GAIN;
    rhs1_strong <= dft_nf_strong * dthr_r;
    rhs2_strong <= rhs1_strong * win_taps;
    rhs3_strong <= rhs2_strong * TWIDDLE_GAIN;
    lhs_lo      <= best_en * count[5:0];
    lhs_hi      <= best_en * count[11:6];
  end

  // Both stored symbols of the early test must hold the window: 2 E > 3 v 127^2 O, with v = 2
  // values a tap read for one segment and 4 for two.
  reg [OWN_W+2:0] coh1;
  reg [OWN_W+16:0] coh2;
  reg coh_ok;

  always @(posedge clk) begin
    coh1   <= long_code ? {2'b00, dft_own, 1'b0} + {1'b0, dft_own, 2'b00} : {3'b000, dft_own} + {2'b00, dft_own, 1'b0};
    coh2   <= coh1 * TWIDDLE_GAIN;
    coh_ok <= best_en > {{(NPL_ACQ_EN_W - OWN_W - 17) {1'b0}}, coh2};
  end

  reg judge;
  wire pass_normal = {lhs_prod, 4'd0} > {{(LW - FW - NPL_ACQ_DTHR_W - 17) {1'b0}}, rhs3};
  wire pass_strong = {4'd0, lhs_prod} > {{(LW - FW - NPL_ACQ_DTHR_W - 17) {1'b0}}, rhs3_strong};
  wire pass_early = {1'b0, lhs_prod, 3'd0} > {{(LW - FW - NPL_ACQ_DTHR_W - 17) {1'b0}}, rhs3_strong};
  wire take_normal = dft_normal && pass_normal;
  wire take_strong = (dft_strong && pass_strong) || (dft_early && coh_ok && pass_early);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge <= 1'b0;
      found <= 1'b0;
      found_strong <= 1'b0;
      eval_done <= 1'b0;
    end else if (srst || !enable) begin
      judge <= 1'b0;
      found <= 1'b0;
      found_strong <= 1'b0;
      eval_done <= 1'b0;
    end else begin
      judge <= dft_busy && (step == judge_step);
      eval_done <= judge;
      found <= judge && (take_normal || take_strong);
      found_strong <= judge && take_strong;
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
