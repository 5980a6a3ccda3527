module npl_fp #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    rrc_abort,
    cfg,
    sfd_fp_start,
    sfd_fp_bank,
    cir_fp_rvld,
    cir_fp_rdata,
    cir_exp_pre,
    cir_exp_sts,
    fp_cir_rd,
    fp_cir_bank,
    fp_cir_row,
    fp_busy,
    fp_done,
    fp_bank,
    fp_tap,
    fp_frac,
    fp_peak_tap,
    fp_fp_pow,
    fp_peak_pow,
    fp_noise,
    fp_mpath,
    fp_nlos,
    fp_rake_vld,
    fp_rake_n,
    fp_rake_tap,
    fp_rake_wi,
    fp_rake_wq,
    fp_sts_time,
    fp_sts_pow,
    fp_sts_peak,
    fp_present,
    fp_sts_weak,
    fp_ref_pow,
    fp_joint,
    fp_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_fp_regs.vh"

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
  localparam TIME_W = NPL_TAP_W + NPL_TICK_CHIP_LOG2 + 1;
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
  input wire srst;
  input wire rrc_abort;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire sfd_fp_start;
  input wire sfd_fp_bank;
  input wire cir_fp_rvld;
  input wire [LANES*WORD_W-1:0] cir_fp_rdata;
  input wire [NPL_EXP_W-1:0] cir_exp_pre;
  input wire [NPL_EXP_W-1:0] cir_exp_sts;
  output wire fp_cir_rd;
  output wire fp_cir_bank;
  output wire [ROW_W-1:0] fp_cir_row;
  output wire fp_busy;
  output reg fp_done;
  output reg fp_bank;
  output reg [NPL_TAP_W-1:0] fp_tap;
  output reg [NPL_FRAC_W-1:0] fp_frac;
  output reg [NPL_TAP_W-1:0] fp_peak_tap;
  output reg [NPL_POW_W-1:0] fp_fp_pow;
  output reg [NPL_POW_W-1:0] fp_peak_pow;
  output reg [NPL_POW_W-1:0] fp_noise;
  output reg fp_mpath;
  output reg fp_nlos;
  output reg fp_rake_vld;
  output reg [4:0] fp_rake_n;
  output reg [NPL_RAKE_N*NPL_TAP_W-1:0] fp_rake_tap;
  output reg [NPL_RAKE_N*NPL_RAKE_W-1:0] fp_rake_wi;
  output reg [NPL_RAKE_N*NPL_RAKE_W-1:0] fp_rake_wq;
  output reg signed [TIME_W-1:0] fp_sts_time;
  output reg [NPL_POW_W-1:0] fp_sts_pow;
  output reg [NPL_POW_W-1:0] fp_sts_peak;
  output reg fp_present;
  output reg fp_sts_weak;
  output reg [NPL_POW_W-1:0] fp_ref_pow;
  output reg fp_joint;
  output wire [NPL_STS_BITS-1:0] fp_stat;

  // configuration
  // The bank exponents are not read, because every result is relative to taps of one bank.
  wire unused_inputs = &{1'b0, cfg, cir_exp_pre, cir_exp_sts, 1'b0};
  wire [NPL_TAP_W-1:0] cfg_noise_start = cfg[NPL_FP_NOISE_START_LSB+:NPL_FP_NOISE_START_W];
  wire [3:0] cfg_noise_log2 = cfg[NPL_FP_NOISE_LOG2_LSB+:NPL_FP_NOISE_LOG2_W];
  wire [7:0] cfg_win = cfg[NPL_FP_WIN_LSB+:NPL_FP_WIN_W];
  wire [7:0] cfg_present = cfg[NPL_FP_PRESENT_LSB+:NPL_FP_PRESENT_W];
  wire [7:0] cfg_nf = cfg[NPL_FP_NF_LSB+:NPL_FP_NF_W];
  wire [7:0] cfg_pf = cfg[NPL_FP_PF_LSB+:NPL_FP_PF_W];
  wire [7:0] cfg_nf_sts = cfg[NPL_FP_NF_STS_LSB+:NPL_FP_NF_STS_W];
  wire [7:0] cfg_pf_sts = cfg[NPL_FP_PF_STS_LSB+:NPL_FP_PF_STS_W];
  wire [7:0] cfg_mp_frac = cfg[NPL_FP_MP_FRAC_LSB+:NPL_FP_MP_FRAC_W];
  wire [4:0] cfg_mp_win = cfg[NPL_FP_MP_WIN_LSB+:NPL_FP_MP_WIN_W];
  wire [4:0] cfg_nlos_db = cfg[NPL_FP_NLOS_DB_LSB+:NPL_FP_NLOS_DB_W];
  wire [4:0] cfg_rake_n = cfg[NPL_FP_RAKE_N_LSB+:NPL_FP_RAKE_N_W];
  wire [7:0] cfg_nf_joint = cfg[NPL_FP_NF_JOINT_LSB+:NPL_FP_NF_JOINT_W];
  wire [4:0] cfg_fallback = cfg[NPL_FP_FALLBACK_LSB+:NPL_FP_FALLBACK_W];
  wire [5:0] cfg_rake_win = cfg[NPL_FP_RAKE_WIN_LSB+:NPL_FP_RAKE_WIN_W];

  // An abort ends a run as the soft reset does and wins over a start in the same cycle.
  wire stop = srst || rrc_abort;
  wire joint_start;
  wire joint_busy;
  wire joint_done;

  reg [3:0] state;
  reg pre_busy;
  reg pre_rd;
  reg [ROW_W-1:0] pre_row;
  reg [ROW_W-1:0] issue_row;
  reg [ROW_W-1:0] issue_last;
  reg [ROW_W-1:0] ret_row;
  reg [2:0] drain;
  reg [15:0] cycles;

  // powers of a returned row
  reg pw_vld;
  reg [ROW_W-1:0] pw_row;
  reg [POW_W-1:0] pw[0:LANES-1];
  reg [LANES*WORD_W-1:0] raw;
  integer lane;

  always @(posedge clk) begin
    pw_row <= ret_row;
    raw    <= cir_fp_rdata;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pw[lane] <= $signed(cir_fp_rdata[lane*WORD_W+:CW]) * $signed(cir_fp_rdata[lane*WORD_W+:CW]) +
          $signed(cir_fp_rdata[lane*WORD_W+CW+:CW]) * $signed(cir_fp_rdata[lane*WORD_W+CW+:CW]);
    end
  end

  // Reads issued before an abort still return, because the CIR unit stops only on a soft reset, and a run
  // started in the next cycle must not take them. They are counted and dropped.
  reg [2:0] reads_out;
  reg [2:0] reads_drop;
  wire [2:0] reads_next = reads_out + {2'd0, fp_cir_rd} - {2'd0, cir_fp_rvld};
  wire read_back = cir_fp_rvld && reads_drop == 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out  <= 3'd0;
      reads_drop <= 3'd0;
    end else if (srst) begin
      reads_out  <= 3'd0;
      reads_drop <= 3'd0;
    end else begin
      reads_out <= reads_next;
      if (rrc_abort) reads_drop <= reads_next;
      else if (cir_fp_rvld && reads_drop != 3'd0) reads_drop <= reads_drop - 1'b1;
    end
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

  reg [POW_W-1:0] peak;
  reg [NPL_TAP_W-1:0] peak_tap;
  reg [NOISE_W-1:0] noise_sum;
  reg [POW_W-1:0] noise;
  reg [POW_W-1:0] thr;
  reg [7:0] nf_run;
  reg [7:0] pf_run;
  reg [POW_W+7:0] thr_noise;
  reg [POW_W+7:0] thr_peak;
  reg [POW_W+7:0] thr_mp;
  reg [NPL_TAP_W-1:0] edge_lo;
  reg [NPL_TAP_W-1:0] edge_hit_tap;
  reg [NPL_TAP_W-1:0] first_tap;
  reg found;
  reg anchored;

  // preamble results kept for the STS run of the same frame
  reg keep_vld;
  reg [NPL_TAP_W-1:0] keep_tap;
  reg [NPL_TAP_W-1:0] keep_peak_tap;
  reg [POW_W-1:0] keep_peak;
  reg [POW_W-1:0] keep_noise;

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
  wire [6:0] interp_phi;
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
      cycles         <= 16'd0;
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
      if (fp_busy) cycles <= cycles + 1'b1;
      if (joint_start) cycles <= 16'd0;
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
          if (sfd_fp_start && sfd_fp_bank == NPL_BANK_PRE && !joint_busy) begin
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
            cycles         <= 16'd0;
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
      .phi  (interp_phi)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) interp_busy <= 1'b0;
    else if (stop || interp_done) interp_busy <= 1'b0;
    else if (interp_go) interp_busy <= 1'b1;
  end

  // rake fingers
  wire [4:0] rake_count;
  wire [BUF_TAPS*POW_W-1:0] buf_pow_flat;
  wire [BUF_TAPS*WORD_W-1:0] buf_tap_flat;
  wire [NPL_RAKE_N*NPL_TAP_W-1:0] finger_tap_flat;
  wire [NPL_RAKE_N*WORD_W-1:0] finger_h_flat;
  wire [NPL_TAP_W-1:0] finger_tap[0:NPL_RAKE_N-1];
  wire [WORD_W-1:0] finger_h[0:NPL_RAKE_N-1];
  reg [BUF_W-1:0] offset[0:BUF_TAPS-1];
  integer slot;

  genvar entry;
  generate
    for (entry = 0; entry < BUF_TAPS; entry = entry + 1) begin : g_buf
      assign buf_pow_flat[entry*POW_W+:POW_W]   = buf_pow[entry];
      assign buf_tap_flat[entry*WORD_W+:WORD_W] = buf_tap[entry];
    end
    for (entry = 0; entry < NPL_RAKE_N; entry = entry + 1) begin : g_finger
      assign finger_tap[entry] = finger_tap_flat[entry*NPL_TAP_W+:NPL_TAP_W];
      assign finger_h[entry]   = finger_h_flat[entry*WORD_W+:WORD_W];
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

  // weight scale from the strongest finger
  wire [CW-1:0] lead_i = finger_h[0][CW-1] ? ~finger_h[0][0+:CW] + 1'b1 : finger_h[0][0+:CW];
  wire [CW-1:0] lead_q = finger_h[0][WORD_W-1] ? ~finger_h[0][CW+:CW] + 1'b1 : finger_h[0][CW+:CW];
  wire [CW-1:0] lead = (lead_i > lead_q) ? lead_i : lead_q;
  reg [3:0] weight_shift;
  integer bit_index;

  always @(*) begin
    weight_shift = 4'd0;
    for (bit_index = NPL_RAKE_W - 1; bit_index < CW; bit_index = bit_index + 1) begin
      if (lead[bit_index]) weight_shift = bit_index[3:0] - (NPL_RAKE_W - 2);
    end
  end

  function [NPL_RAKE_W-1:0] weight;
    input [CW-1:0] value;
    input [3:0] amount;
    input negate;
    reg signed [CW:0] scaled;
    begin
      scaled = $signed({value[CW-1], value}) >>> amount;
      if (negate) scaled = -scaled;
      if (scaled > $signed(17'sd127)) weight = 8'sd127;
      else if (scaled < -$signed(17'sd127)) weight = -8'sd127;
      else weight = scaled[NPL_RAKE_W-1:0];
    end
  endfunction

  // power outputs on a common scale that fits the peak in 16 bits
  reg [4:0] pow_shift;
  always @(*) begin
    pow_shift = 5'd0;
    for (bit_index = NPL_POW_W; bit_index < POW_W; bit_index = bit_index + 1) begin
      if (peak[bit_index]) pow_shift = bit_index[4:0] - (NPL_POW_W - 1);
    end
  end

  wire [POW_W-1:0] first_pow = buf_pow[first_tap[BUF_W-1:0]];
  wire [POW_W-1:0] first_scaled = first_pow >> pow_shift;
  wire [POW_W-1:0] peak_scaled = peak >> pow_shift;
  wire [POW_W-1:0] noise_scaled = noise >> pow_shift;

  // upper bits are zero by the scaling, slots and rows by construction
  wire unused_bits = &{1'b0, first_scaled[POW_W-1:NPL_POW_W], peak_scaled[POW_W-1:NPL_POW_W],
                       noise_scaled[POW_W-1:NPL_POW_W], edge_lo_n[NPL_TAP_W], edge_start[2:0],
                       noise_mean[NOISE_W-1:POW_W], cfg_present, cfg_nf_sts, cfg_pf_sts, cfg_nf_joint, cfg_fallback};
  wire [15:0] nlos_scale;
  npl_fp_db u_db (
      .db   (cfg_nlos_db),
      .scale(nlos_scale)
  );

  reg mpath_any;
  integer mp_slot;
  always @(*) begin
    mpath_any = 1'b0;
    for (mp_slot = 0; mp_slot < BUF_TAPS; mp_slot = mp_slot + 1) begin
      if (offset[mp_slot] >= 6'd2 && {1'b0, offset[mp_slot]} <= {2'd0, cfg_mp_win} &&
          {1'b0, first_tap} + {5'd0, offset[mp_slot]} < CIR_TAPS[NPL_TAP_W:0] &&
          {8'd0, buf_pow[mp_slot]} > (thr_mp >> 8))
        mpath_any = 1'b1;
    end
  end

  // STS run: joint first path of both banks and the inputs of the STS check
  assign joint_start = sfd_fp_start && sfd_fp_bank == NPL_BANK_STS && state == ST_IDLE && !joint_busy && !stop;
  wire joint_rd;
  wire joint_bank;
  wire [ROW_W-1:0] joint_row;
  wire [NPL_TAP_W-1:0] joint_tap;
  wire [NPL_FRAC_W-1:0] joint_frac;
  wire [POW_W-1:0] joint_fp_pow;
  wire [NPL_TAP_W-1:0] joint_peak_tap;
  wire [NPL_TAP_W-1:0] joint_sts_tap;
  wire signed [TIME_W-1:0] joint_sts_time;
  wire [POW_W-1:0] joint_sts_pow;
  wire [POW_W-1:0] joint_sts_peak;
  wire joint_present;
  wire joint_verifiable;
  wire [POW_W-1:0] joint_ref_pow;
  wire joint_used;
  wire [1:0] joint_shift;

  npl_fp_joint #(
      .CIR_TAPS(CIR_TAPS)
  ) u_joint (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .start          (joint_start),
      .cfg_noise_start(cfg_noise_start),
      .cfg_noise_log2 (cfg_noise_log2),
      .cfg_win        (cfg_win),
      .cfg_pf         (cfg_pf),
      .cfg_nf_sts     (cfg_nf_sts),
      .cfg_pf_sts     (cfg_pf_sts),
      .cfg_nf_joint   (cfg_nf_joint),
      .cfg_present    (cfg_present),
      .cfg_fallback   (cfg_fallback),
      .keep_vld       (keep_vld),
      .keep_tap       (keep_tap),
      .keep_peak_tap  (keep_peak_tap),
      .keep_peak      (keep_peak),
      .keep_noise     (keep_noise),
      .read_back      (read_back),
      .rdata          (cir_fp_rdata),
      .rd             (joint_rd),
      .rd_bank        (joint_bank),
      .rd_row         (joint_row),
      .busy           (joint_busy),
      .done           (joint_done),
      .res_tap        (joint_tap),
      .res_frac       (joint_frac),
      .res_fp_pow     (joint_fp_pow),
      .res_peak_tap   (joint_peak_tap),
      .res_sts_tap    (joint_sts_tap),
      .res_sts_time   (joint_sts_time),
      .res_sts_pow    (joint_sts_pow),
      .res_sts_peak   (joint_sts_peak),
      .res_present    (joint_present),
      .res_verifiable (joint_verifiable),
      .res_ref_pow    (joint_ref_pow),
      .res_joint      (joint_used),
      .res_shift      (joint_shift)
  );

  assign fp_busy     = pre_busy || joint_busy;
  assign fp_cir_rd   = pre_rd || joint_rd;
  assign fp_cir_bank = joint_busy ? joint_bank : NPL_BANK_PRE;
  assign fp_cir_row  = joint_busy ? joint_row : pre_row;

  // powers of each bank on a scale that fits its peak in 16 bits
  function [4:0] scale_shift;
    input [POW_W-1:0] value;
    integer position;
    begin
      scale_shift = 5'd0;
      for (position = NPL_POW_W; position < POW_W; position = position + 1) begin
        if (value[position]) scale_shift = position[4:0] - (NPL_POW_W - 1);
      end
    end
  endfunction

  wire [4:0] keep_shift = scale_shift(keep_peak);
  wire [4:0] sts_shift = scale_shift(joint_sts_peak);
  wire [POW_W-1:0] joint_fp_scaled = joint_fp_pow >> keep_shift;
  wire [POW_W-1:0] keep_peak_scaled = keep_peak >> keep_shift;
  wire [POW_W-1:0] keep_noise_scaled = keep_noise >> keep_shift;
  wire [POW_W-1:0] ref_pow_scaled = joint_ref_pow >> keep_shift;
  wire [POW_W-1:0] sts_pow_scaled = joint_sts_pow >> sts_shift;
  wire [POW_W-1:0] sts_peak_scaled = joint_sts_peak >> sts_shift;
  wire unused_scaled = &{1'b0, joint_fp_scaled[POW_W-1:NPL_POW_W], keep_peak_scaled[POW_W-1:NPL_POW_W],
                         keep_noise_scaled[POW_W-1:NPL_POW_W], sts_pow_scaled[POW_W-1:NPL_POW_W],
                         sts_peak_scaled[POW_W-1:NPL_POW_W], ref_pow_scaled[POW_W-1:NPL_POW_W], joint_peak_tap};

  integer finger;
  reg [15:0] runs;
  reg [NPL_TAP_W-1:0] st_sts_tap;
  reg [1:0] st_shift;
  reg st_joint;
  reg st_present;
  reg st_weak;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_done     <= 1'b0;
      fp_bank     <= NPL_BANK_PRE;
      fp_tap      <= {NPL_TAP_W{1'b0}};
      fp_frac     <= {NPL_FRAC_W{1'b0}};
      fp_peak_tap <= {NPL_TAP_W{1'b0}};
      fp_fp_pow   <= {NPL_POW_W{1'b0}};
      fp_peak_pow <= {NPL_POW_W{1'b0}};
      fp_noise    <= {NPL_POW_W{1'b0}};
      fp_mpath    <= 1'b0;
      fp_nlos     <= 1'b0;
      fp_rake_vld <= 1'b0;
      fp_rake_n   <= 5'd0;
      fp_rake_tap <= {NPL_RAKE_N * NPL_TAP_W{1'b0}};
      fp_rake_wi  <= {NPL_RAKE_N * NPL_RAKE_W{1'b0}};
      fp_rake_wq  <= {NPL_RAKE_N * NPL_RAKE_W{1'b0}};
      fp_sts_time <= {TIME_W{1'b0}};
      fp_sts_pow  <= {NPL_POW_W{1'b0}};
      fp_sts_peak <= {NPL_POW_W{1'b0}};
      fp_present  <= 1'b0;
      fp_sts_weak <= 1'b0;
      fp_ref_pow  <= {NPL_POW_W{1'b0}};
      fp_joint    <= 1'b0;
      st_sts_tap  <= {NPL_TAP_W{1'b0}};
      st_shift    <= 2'd0;
      st_joint    <= 1'b0;
      st_present  <= 1'b0;
      st_weak     <= 1'b0;
      runs        <= 16'd0;
    end else if (stop) begin
      fp_done     <= 1'b0;
      fp_rake_vld <= 1'b0;
    end else begin
      fp_done <= state == ST_DONE || joint_done;
      if (joint_done) begin
        runs        <= runs + 1'b1;
        fp_bank     <= NPL_BANK_STS;
        fp_tap      <= joint_tap;
        fp_frac     <= joint_frac;
        fp_peak_tap <= keep_peak_tap;
        fp_fp_pow   <= joint_fp_scaled[NPL_POW_W-1:0];
        fp_peak_pow <= keep_peak_scaled[NPL_POW_W-1:0];
        fp_noise    <= keep_noise_scaled[NPL_POW_W-1:0];
        fp_nlos     <= {joint_fp_pow, 16'd0} < keep_peak * nlos_scale;
        fp_sts_time <= joint_sts_time;
        fp_sts_pow  <= sts_pow_scaled[NPL_POW_W-1:0];
        fp_sts_peak <= sts_peak_scaled[NPL_POW_W-1:0];
        fp_present  <= joint_present;
        fp_sts_weak <= !joint_verifiable;
        fp_ref_pow  <= ref_pow_scaled[NPL_POW_W-1:0];
        fp_joint    <= joint_used;
        st_sts_tap  <= joint_sts_tap;
        st_shift    <= joint_shift;
        st_joint    <= joint_used;
        st_present  <= joint_present;
        st_weak     <= !joint_verifiable;
      end
      if (sfd_fp_start && state == ST_IDLE && sfd_fp_bank == NPL_BANK_PRE) fp_rake_vld <= 1'b0;
      if (state == ST_DONE) begin
        runs        <= runs + 1'b1;
        fp_bank     <= NPL_BANK_PRE;
        fp_joint    <= 1'b0;
        fp_tap      <= first_tap;
        fp_frac     <= interp_phi;
        fp_peak_tap <= peak_tap;
        fp_fp_pow   <= first_scaled[NPL_POW_W-1:0];
        fp_peak_pow <= peak_scaled[NPL_POW_W-1:0];
        fp_noise    <= noise_scaled[NPL_POW_W-1:0];
        fp_mpath    <= mpath_any;
        fp_nlos     <= {first_pow, 16'd0} < peak * nlos_scale;
        begin
          fp_rake_vld <= 1'b1;
          fp_rake_n   <= rake_count;
          for (finger = 0; finger < NPL_RAKE_N; finger = finger + 1) begin
            if (finger < rake_count) begin
              fp_rake_tap[finger*NPL_TAP_W+:NPL_TAP_W] <= finger_tap[finger];
              fp_rake_wi[finger*NPL_RAKE_W+:NPL_RAKE_W] <= weight(
                  finger_h[finger][0+:CW], weight_shift, 1'b0
              );
              fp_rake_wq[finger*NPL_RAKE_W+:NPL_RAKE_W] <= weight(
                  finger_h[finger][CW+:CW], weight_shift, 1'b1
              );
            end else begin
              fp_rake_tap[finger*NPL_TAP_W+:NPL_TAP_W]  <= {NPL_TAP_W{1'b0}};
              fp_rake_wi[finger*NPL_RAKE_W+:NPL_RAKE_W] <= {NPL_RAKE_W{1'b0}};
              fp_rake_wq[finger*NPL_RAKE_W+:NPL_RAKE_W] <= {NPL_RAKE_W{1'b0}};
            end
          end
        end
      end
    end
  end

  assign fp_stat = {
    32'd0,
    runs,
    cycles,
    7'd0,
    st_weak,
    st_present,
    st_joint,
    st_shift,
    st_sts_tap,
    fp_peak_tap,
    7'd0,
    fp_rake_n,
    fp_nlos,
    fp_mpath,
    fp_bank,
    fp_frac,
    fp_tap
  };

endmodule
