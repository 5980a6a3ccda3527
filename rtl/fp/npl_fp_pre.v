module npl_fp_pre #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    stop,
    start,
    read_back,
    rdata,
    cfg_noise_start,
    cfg_noise_log2,
    cfg_win,
    cfg_nf,
    cfg_pf,
    cfg_mp_frac,
    cfg_mp_win,
    cfg_rake_n,
    cfg_rake_win,
    rd,
    row,
    busy,
    idle,
    done,
    keep_vld,
    keep_tap,
    keep_peak_tap,
    keep_peak,
    keep_noise,
    first_tap,
    first_frac,
    first_pow,
    peak_tap,
    peak,
    noise,
    mpath,
    rake_count,
    finger_tap_flat,
    finger_h_flat
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam CW = NPL_CIR_W;
  localparam WORD_W = 2 * CW;
  localparam ROWS = CIR_TAPS / 8;
  localparam ROW_W = NPL_TAP_W - 3;
  localparam POW_W = 2 * CW;
  localparam PAIR_W = POW_W + 2;
  localparam BUF_ROWS = 8;
  localparam BUF_TAPS = 8 * BUF_ROWS;
  localparam BUF_W = 6;
  localparam RAKE_SPAN = 32;
  localparam [ROW_W-1:0] TAIL_ROWS = 5;
  localparam NOISE_W = POW_W + 10;
  localparam [2:0] PIPE_WAIT = 3'd6;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PEAK = 4'd1;
  localparam [3:0] ST_PEAK_END = 4'd2;
  localparam [3:0] ST_NOISE = 4'd3;
  localparam [3:0] ST_THR = 4'd4;
  localparam [3:0] ST_THR_MAX = 4'd5;
  localparam [3:0] ST_EDGE = 4'd6;
  localparam [3:0] ST_EDGE_END = 4'd7;
  localparam [3:0] ST_POST = 4'd8;
  localparam [3:0] ST_DONE = 4'd9;

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire start;
  input wire read_back;
  input wire [LANES*WORD_W-1:0] rdata;
  input wire [NPL_TAP_W-1:0] cfg_noise_start;
  input wire [3:0] cfg_noise_log2;
  input wire [7:0] cfg_win;
  input wire [7:0] cfg_nf;
  input wire [7:0] cfg_pf;
  input wire [7:0] cfg_mp_frac;
  input wire [4:0] cfg_mp_win;
  input wire [4:0] cfg_rake_n;
  input wire [5:0] cfg_rake_win;
  output wire rd;
  output wire [ROW_W-1:0] row;
  output wire busy;
  output wire idle;
  output wire done;
  output reg keep_vld;
  output reg [NPL_TAP_W-1:0] keep_tap;
  output reg [NPL_TAP_W-1:0] keep_peak_tap;
  output reg [POW_W-1:0] keep_peak;
  output reg [POW_W-1:0] keep_noise;
  output reg [NPL_TAP_W-1:0] first_tap;
  output wire [NPL_FRAC_W-1:0] first_frac;
  output reg [POW_W-1:0] first_pow;
  output reg [NPL_TAP_W-1:0] peak_tap;
  output reg [POW_W-1:0] peak;
  output reg [POW_W-1:0] noise;
  output wire mpath;
  output wire [4:0] rake_count;
  output wire [NPL_RAKE_N*NPL_TAP_W-1:0] finger_tap_flat;
  output wire [NPL_RAKE_N*WORD_W-1:0] finger_h_flat;

  reg [3:0] state;
  reg pre_busy;
  reg pre_rd;
  reg [ROW_W-1:0] pre_row;
  reg [ROW_W-1:0] issue_row;
  reg [ROW_W-1:0] issue_last;
  reg [ROW_W-1:0] ret_row;
  reg [2:0] drain;

  // powers of a returned row
  reg pw_vld;
  reg [ROW_W-1:0] pw_row;
  reg [POW_W-1:0] pw[0:LANES-1];
  reg [LANES*WORD_W-1:0] raw;
  integer lane;

  // The sum reaches its top bit only when both parts are the most negative value, so that bit is decoded
  // alone. As the carry out of the adder it had a short path as well as the long one, and its hold delay
  // fell on the long path.
  function [POW_W-1:0] tap_power;
    input [WORD_W-1:0] word;
    reg [POW_W-2:0] sum;
    begin
      sum = $signed(word[0+:CW]) * $signed(word[0+:CW]) + $signed(word[CW+:CW]) * $signed(word[CW+:CW]);
      tap_power = {word == {1'b1, {(CW - 1) {1'b0}}, 1'b1, {(CW - 1) {1'b0}}}, sum};
    end
  endfunction

  always @(posedge clk) begin
    pw_row <= ret_row;
    raw    <= rdata;
    for (lane = 0; lane < LANES; lane = lane + 1) pw[lane] <= tap_power(rdata[lane*WORD_W+:WORD_W]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pw_vld <= 1'b0;
    else pw_vld <= read_back && pre_busy && !stop;
  end

  // sums of neighbouring taps, one stage after the powers
  // The pair of lane 7 needs lane 0 of the next row and is formed one row late as the carry. The carry
  // that arrives with the first row of a pass belongs to a tap before the window and fails the window test.
  reg [WORD_W-1:0] raw_last;
  reg pw_d_vld;
  reg [ROW_W-1:0] pw_d_row;
  reg [POW_W-1:0] pw_d[0:LANES-1];
  reg [PAIR_W-1:0] pair[0:LANES-2];
  reg [PAIR_W-1:0] carry_pair;

  function [PAIR_W-1:0] pair_power;
    input [WORD_W-1:0] first;
    input [WORD_W-1:0] second;
    reg signed [CW:0] sum_i;
    reg signed [CW:0] sum_q;
    reg signed [PAIR_W-1:0] square_i;
    reg signed [PAIR_W-1:0] square_q;
    begin
      sum_i = $signed({first[CW-1], first[0+:CW]}) + $signed({second[CW-1], second[0+:CW]});
      sum_q = $signed({first[WORD_W-1], first[CW+:CW]}) +
          $signed({second[WORD_W-1], second[CW+:CW]});
      square_i = sum_i * sum_i;
      square_q = sum_q * sum_q;
      pair_power = square_i + square_q;
    end
  endfunction

  always @(posedge clk) begin
    raw_last   <= raw[(LANES-1)*WORD_W+:WORD_W];
    pw_d_row   <= pw_row;
    carry_pair <= pair_power(raw_last, raw[0+:WORD_W]);
    for (lane = 0; lane < LANES; lane = lane + 1) pw_d[lane] <= pw[lane];
    for (lane = 0; lane < LANES - 1; lane = lane + 1) begin
      pair[lane] <= pair_power(raw[lane*WORD_W+:WORD_W], raw[(lane+1)*WORD_W+:WORD_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pw_d_vld <= 1'b0;
    else pw_d_vld <= pw_vld && !stop;
  end

  // peak and noise of a row
  reg [POW_W-1:0] row_max;
  reg [2:0] row_lane;
  reg [POW_W+3:0] row_noise;
  reg [POW_W-1:0] best;
  reg [2:0] best_lane;
  reg [POW_W+3:0] noise_part;
  reg [NPL_TAP_W:0] tap_n;
  reg [NPL_TAP_W:0] noise_dist;
  reg [NPL_TAP_W:0] noise_len;

  always @(*) begin
    best       = pw[0];
    best_lane  = 3'd0;
    noise_part = {(POW_W + 4) {1'b0}};
    noise_len  = {{NPL_TAP_W{1'b0}}, 1'b1} << cfg_noise_log2;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (pw[lane] > best) begin
        best      = pw[lane];
        best_lane = lane[2:0];
      end
      tap_n = {1'b0, pw_row, lane[2:0]};
      noise_dist = (tap_n >= {1'b0, cfg_noise_start}) ? tap_n - {1'b0, cfg_noise_start} :
                   tap_n + CIR_TAPS[NPL_TAP_W:0] - {1'b0, cfg_noise_start};
      if (noise_dist < noise_len) noise_part = noise_part + {4'd0, pw[lane]};
    end
  end

  reg peak_vld;
  reg [ROW_W-1:0] peak_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) peak_vld <= 1'b0;
    else peak_vld <= pw_vld && (state == ST_PEAK || state == ST_PEAK_END);
  end

  always @(posedge clk) begin
    row_max   <= best;
    row_lane  <= best_lane;
    row_noise <= noise_part;
    peak_row  <= pw_row;
  end

  reg [NOISE_W-1:0] noise_sum;
  reg [POW_W-1:0] thr;
  reg [7:0] nf_run;
  reg [7:0] pf_run;
  reg [POW_W+7:0] thr_noise;
  reg [POW_W+7:0] thr_peak;
  reg [POW_W+7:0] thr_mp;
  reg [NPL_TAP_W-1:0] edge_lo;
  reg [NPL_TAP_W-1:0] edge_hit_tap;
  reg found;
  reg anchored;

  // leading edge of a row, a tap or the pair it starts above threshold
  reg [LANES-1:0] hit;
  reg [2:0] hit_lane;
  reg any_hit;
  reg [NPL_TAP_W:0] edge_tap;
  wire [PAIR_W-1:0] thr_pair = {1'b0, thr, 1'b0};
  wire [NPL_TAP_W:0] carry_tap = {1'b0, pw_d_row, 3'd0} - 1'b1;
  wire carry_hit = carry_tap >= {1'b0, edge_lo} && carry_tap <= {1'b0, peak_tap} && carry_pair > thr_pair;

  always @(*) begin
    hit_lane = 3'd0;
    any_hit  = 1'b0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      edge_tap = {1'b0, pw_d_row, lane[2:0]};
      hit[lane] = (edge_tap >= {1'b0, edge_lo}) && (edge_tap <= {1'b0, peak_tap}) &&
          (pw_d[lane] > thr || (lane < LANES - 1 && pair[lane%(LANES-1)] > thr_pair));
      if (hit[lane]) begin
        hit_lane = lane[2:0];
        any_hit  = 1'b1;
      end
    end
  end

  // window buffer: the last eight rows of the edge pass, tap t in slot t mod 64
  reg [WORD_W-1:0] buf_tap[0:BUF_TAPS-1];
  reg [POW_W-1:0] buf_pow[0:BUF_TAPS-1];
  wire edge_pass = state == ST_EDGE || state == ST_EDGE_END;

  always @(posedge clk) begin
    if (pw_vld && edge_pass) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        buf_tap[{pw_row[2:0], lane[2:0]}] <= raw[lane*WORD_W+:WORD_W];
        buf_pow[{pw_row[2:0], lane[2:0]}] <= pw[lane];
      end
    end
  end

  // strongest of the edge tap and the two after it, the lower tap on a tie
  reg [NPL_TAP_W-1:0] anchor_tap;
  reg [POW_W-1:0] anchor_pow;
  reg [NPL_TAP_W:0] anchor_next;
  integer step_index;

  always @(*) begin
    anchor_tap = edge_hit_tap;
    anchor_pow = buf_pow[edge_hit_tap[BUF_W-1:0]];
    for (step_index = 1; step_index <= 2; step_index = step_index + 1) begin
      anchor_next = {1'b0, edge_hit_tap} + step_index[NPL_TAP_W:0];
      if (anchor_next < CIR_TAPS[NPL_TAP_W:0] && buf_pow[anchor_next[BUF_W-1:0]] > anchor_pow) begin
        anchor_tap = anchor_next[NPL_TAP_W-1:0];
        anchor_pow = buf_pow[anchor_next[BUF_W-1:0]];
      end
    end
  end

  // control
  wire [NPL_TAP_W:0] edge_lo_n = (peak_tap > {2'd0, cfg_win}) ? peak_tap - {2'd0, cfg_win} : {NPL_TAP_W + 1{1'b0}};
  wire [NPL_TAP_W-1:0] edge_start = (edge_lo > 10'd2) ? edge_lo - 10'd2 : 10'd0;
  wire [ROW_W:0] peak_stop = {1'b0, peak_tap[NPL_TAP_W-1:3]} + {1'b0, TAIL_ROWS};
  wire [ROW_W:0] found_stop = {1'b0, edge_hit_tap[NPL_TAP_W-1:3]} + {1'b0, TAIL_ROWS};
  wire [ROW_W:0] stop_row = found ? found_stop : peak_stop;
  wire last_issue = {1'b0, issue_row} >= stop_row || issue_row == ROWS[ROW_W-1:0] - 1'b1;
  wire [NOISE_W-1:0] noise_mean = noise_sum >> cfg_noise_log2;
  wire post_done;
  wire interp_done;
  reg interp_go;
  reg interp_started;
  reg rake_go;
  reg interp_busy;
  wire rake_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      pre_busy        <= 1'b0;
      pre_rd      <= 1'b0;
      pre_row     <= {ROW_W{1'b0}};
      issue_row      <= {ROW_W{1'b0}};
      issue_last     <= {ROW_W{1'b0}};
      ret_row        <= {ROW_W{1'b0}};
      drain          <= 3'd0;
      peak           <= {POW_W{1'b0}};
      peak_tap       <= {NPL_TAP_W{1'b0}};
      noise_sum      <= {NOISE_W{1'b0}};
      noise          <= {POW_W{1'b0}};
      thr            <= {POW_W{1'b0}};
      thr_noise      <= {(POW_W + 8) {1'b0}};
      thr_peak       <= {(POW_W + 8) {1'b0}};
      thr_mp         <= {(POW_W + 8) {1'b0}};
      nf_run         <= 8'd0;
      pf_run         <= 8'd0;
      edge_lo        <= {NPL_TAP_W{1'b0}};
      edge_hit_tap   <= {NPL_TAP_W{1'b0}};
      first_tap      <= {NPL_TAP_W{1'b0}};
      found          <= 1'b0;
      anchored       <= 1'b0;
      keep_vld       <= 1'b0;
      keep_tap       <= {NPL_TAP_W{1'b0}};
      keep_peak_tap  <= {NPL_TAP_W{1'b0}};
      keep_peak      <= {POW_W{1'b0}};
      keep_noise     <= {POW_W{1'b0}};
      interp_go      <= 1'b0;
      interp_started <= 1'b0;
      rake_go        <= 1'b0;
    end else if (stop) begin
      state     <= ST_IDLE;
      pre_busy   <= 1'b0;
      pre_rd <= 1'b0;
      keep_vld  <= 1'b0;
      interp_go <= 1'b0;
      rake_go   <= 1'b0;
    end else begin
      interp_go <= 1'b0;
      rake_go   <= 1'b0;
      if (read_back && pre_busy) ret_row <= ret_row + 1'b1;
      if (drain != 3'd0) drain <= drain - 1'b1;

      // peak and noise accumulation
      if (peak_vld) begin
        if (row_max > peak) begin
          peak     <= row_max;
          peak_tap <= {peak_row, row_lane};
        end
        noise_sum <= noise_sum + {{(NOISE_W - POW_W - 4) {1'b0}}, row_noise};
      end

      // leading edge, first hit in address order
      if (pw_d_vld && edge_pass && !found) begin
        if (carry_hit) begin
          found        <= 1'b1;
          edge_hit_tap <= carry_tap[NPL_TAP_W-1:0];
        end else if (any_hit) begin
          found        <= 1'b1;
          edge_hit_tap <= {pw_d_row, hit_lane};
        end
      end

      // first path at the strongest of the edge tap and the two after it
      // The edge tap is known once the row after it is written, so every tap up to the edge tap + 4 is in.
      if (edge_pass && found && !anchored) begin
        first_tap <= anchor_tap;
        anchored  <= 1'b1;
      end

      // interpolation starts once the first path is placed
      if (edge_pass && anchored && !interp_started) begin
        interp_go      <= 1'b1;
        interp_started <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            state          <= ST_PEAK;
            pre_busy        <= 1'b1;
            pre_rd      <= 1'b1;
            pre_row     <= {ROW_W{1'b0}};
            issue_row      <= {ROW_W{1'b0}};
            issue_last     <= ROWS[ROW_W-1:0] - 1'b1;
            ret_row        <= {ROW_W{1'b0}};
            peak           <= {POW_W{1'b0}};
            peak_tap       <= {NPL_TAP_W{1'b0}};
            noise_sum      <= {NOISE_W{1'b0}};
            found          <= 1'b0;
            anchored       <= 1'b0;
            keep_vld       <= 1'b0;
            interp_started <= 1'b0;
          end
        end

        ST_PEAK: begin
          if (issue_row == issue_last) begin
            pre_rd <= 1'b0;
            drain     <= PIPE_WAIT;
            state     <= ST_PEAK_END;
          end else begin
            issue_row  <= issue_row + 1'b1;
            pre_row <= issue_row + 1'b1;
          end
        end

        ST_PEAK_END: if (drain == 3'd0) state <= ST_NOISE;

        ST_NOISE: begin
          noise  <= noise_mean[POW_W-1:0];
          nf_run <= cfg_nf;
          pf_run <= cfg_pf;
          state  <= ST_THR;
        end

        ST_THR: begin
          thr_noise <= nf_run * noise;
          thr_peak  <= pf_run * peak;
          thr_mp    <= cfg_mp_frac * peak;
          edge_lo   <= edge_lo_n[NPL_TAP_W-1:0];
          state     <= ST_THR_MAX;
        end

        ST_THR_MAX: begin
          thr <= ((thr_noise >> 4) > (thr_peak >> 8)) ? thr_noise[POW_W+3:4] : thr_peak[POW_W+7:8];
          state <= ST_EDGE;
          pre_rd <= 1'b1;
          pre_row <= edge_start[NPL_TAP_W-1:3];
          issue_row <= edge_start[NPL_TAP_W-1:3];
          ret_row <= edge_start[NPL_TAP_W-1:3];
        end

        // one pass from just before the window to five rows past the leading edge, which covers the
        // interpolation taps and the rake span
        ST_EDGE: begin
          if (last_issue) begin
            pre_rd <= 1'b0;
            drain     <= PIPE_WAIT;
            state     <= ST_EDGE_END;
          end else begin
            issue_row  <= issue_row + 1'b1;
            pre_row <= issue_row + 1'b1;
          end
        end

        ST_EDGE_END: begin
          if (drain == 3'd0) begin
            if (!found) begin
              edge_hit_tap <= peak_tap;
              found        <= 1'b1;
            end else if (anchored) begin
              state   <= ST_POST;
              rake_go <= 1'b1;
            end
          end
        end

        ST_POST: if (post_done) state <= ST_DONE;

        ST_DONE: begin
          state    <= ST_IDLE;
          pre_busy      <= 1'b0;
          keep_vld      <= 1'b1;
          keep_tap      <= first_tap;
          keep_peak_tap <= peak_tap;
          keep_peak     <= peak;
          keep_noise    <= noise;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // sub-chip interpolation on the taps around the first path
  reg [5*CW-1:0] near_i;
  reg [5*CW-1:0] near_q;
  integer m;
  reg [NPL_TAP_W:0] near_abs;

  always @(*) begin
    for (m = 0; m < 5; m = m + 1) begin
      near_abs = {1'b0, first_tap} + m[NPL_TAP_W:0] - 11'd2;
      if ({1'b0, first_tap} + m[NPL_TAP_W:0] < 11'd2 || near_abs >= CIR_TAPS[NPL_TAP_W:0]) begin
        near_i[m*CW+:CW] = {CW{1'b0}};
        near_q[m*CW+:CW] = {CW{1'b0}};
      end else begin
        near_i[m*CW+:CW] = buf_tap[near_abs[BUF_W-1:0]][0+:CW];
        near_q[m*CW+:CW] = buf_tap[near_abs[BUF_W-1:0]][CW+:CW];
      end
    end
  end

  npl_fp_interp #(
      .CW(CW)
  ) u_interp (
      .clk  (clk),
      .rst_n(rst_n),
      .srst (stop),
      .go   (interp_go),
      .h_i  (near_i),
      .h_q  (near_q),
      .done (interp_done),
      .phi  (first_frac)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) interp_busy <= 1'b0;
    else if (stop || interp_done) interp_busy <= 1'b0;
    else if (interp_go) interp_busy <= 1'b1;
  end

  // rake fingers
  wire [BUF_TAPS*POW_W-1:0] buf_pow_flat;
  wire [BUF_TAPS*WORD_W-1:0] buf_tap_flat;
  reg [BUF_W-1:0] offset[0:BUF_TAPS-1];
  integer slot;

  genvar entry;
  generate
    for (entry = 0; entry < BUF_TAPS; entry = entry + 1) begin : g_buf
      assign buf_pow_flat[entry*POW_W+:POW_W]   = buf_pow[entry];
      assign buf_tap_flat[entry*WORD_W+:WORD_W] = buf_tap[entry];
    end
  endgenerate

  npl_fp_rake #(
      .CIR_TAPS (CIR_TAPS),
      .CW       (CW),
      .BUF_W    (BUF_W),
      .RAKE_SPAN(RAKE_SPAN)
  ) u_rake (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .go             (rake_go),
      .cfg_rake_n     (cfg_rake_n),
      .cfg_rake_win   (cfg_rake_win),
      .first_tap      (first_tap),
      .buf_pow_flat   (buf_pow_flat),
      .buf_tap_flat   (buf_tap_flat),
      .busy           (rake_busy),
      .count          (rake_count),
      .finger_tap_flat(finger_tap_flat),
      .finger_h_flat  (finger_h_flat)
  );

  // tap offsets from the first path, for the multipath flag
  always @(*) begin
    for (slot = 0; slot < BUF_TAPS; slot = slot + 1) begin
      offset[slot] = slot[BUF_W-1:0] - first_tap[BUF_W-1:0];
    end
  end

  assign post_done = !rake_busy && !interp_busy && !rake_go && !interp_go && interp_started;

  // power at the first path and multipath taps above the threshold, registered
  // Both are taken one cycle before ST_DONE reads them, to keep the buffer read and the compare off the
  // result paths. The buffer, first_tap and thr_mp hold still through ST_POST and ST_DONE, so the
  // values read are the same.
  reg [BUF_TAPS-1:0] mp_strong;
  reg mpath_any;
  integer mp_slot;

  always @(posedge clk) begin
    first_pow <= buf_pow[first_tap[BUF_W-1:0]];
    for (mp_slot = 0; mp_slot < BUF_TAPS; mp_slot = mp_slot + 1) begin
      mp_strong[mp_slot] <= {8'd0, buf_pow[mp_slot]} > (thr_mp >> 8);
    end
  end

  always @(*) begin
    mpath_any = 1'b0;
    for (mp_slot = 0; mp_slot < BUF_TAPS; mp_slot = mp_slot + 1) begin
      if (offset[mp_slot] >= 6'd2 && {1'b0, offset[mp_slot]} <= {2'd0, cfg_mp_win} &&
          {1'b0, first_tap} + {5'd0, offset[mp_slot]} < CIR_TAPS[NPL_TAP_W:0] && mp_strong[mp_slot])
        mpath_any = 1'b1;
    end
  end

  assign rd = pre_rd;
  assign row = pre_row;
  assign busy = pre_busy;
  assign idle = state == ST_IDLE;
  assign done = state == ST_DONE;
  assign mpath = mpath_any;

  // upper bits are zero by construction, and a pass starts on a whole row
  wire unused_bits = &{1'b0, edge_lo_n[NPL_TAP_W], edge_start[2:0], noise_mean[NOISE_W-1:POW_W]};

endmodule
