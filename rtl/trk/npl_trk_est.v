module npl_trk_est (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        idle,
    input  wire        searching,
    input  wire [ 6:0] code_len,
    input  wire [ 2:0] spread_log2,
    input  wire        half_segment,
    input  wire [15:0] ratio,
    input  wire        fine_d8,
    input  wire [ 1:0] fine_pairs_log2,
    input  wire [ 3:0] zk_skip,
    input  wire [ 3:0] lead,
    input  wire        ls_en,
    input  wire [ 7:0] fit_min,
    input  wire [23:0] freq_init,
    input  wire [15:0] trim_gain,
    input  wire        acq_det,
    input  wire        acq_det_strong,
    input  wire [ 4:0] acq_det_bin,
    input  wire [23:0] acq_det_diff_i,
    input  wire [23:0] acq_det_diff_q,
    input  wire [71:0] acq_det_qsum_i,
    input  wire [71:0] acq_det_qsum_q,
    input  wire        zk_vld,
    input  wire [21:0] zk_i,
    input  wire [21:0] zk_q,
    input  wire        zk_commit,
    input  wire [21:0] zk_diff_i,
    input  wire [21:0] zk_diff_q,
    input  wire [21:0] zk_noise_i,
    input  wire [21:0] zk_noise_q,
    input  wire        zk_split,
    input  wire [ 9:0] drift_mid,
    input  wire        window_slip,
    input  wire        sfd_det,
    output reg         freq_load,
    output reg  [23:0] freq_est,
    output reg         phase_add,
    output reg  [31:0] phase_step,
    output reg         lock_req,
    output reg         lock_pulse,
    output reg         ppm_vld,
    output reg  [15:0] ppm,
    output reg         ppm_full,
    output reg  [41:0] drift_rate,
    output reg         adjust_vld,
    output reg  [41:0] adjust,
    output reg  [ 7:0] timing_last,
    output reg  [ 3:0] timing_count,
    output reg         trim_vld,
    output reg  [15:0] trim_delta,
    output reg         fine_done,
    output reg         zk_missed,
    output reg  [ 8:0] fit_count,
    output reg  [31:0] fit_slope
);

  localparam QSUM_W = 18;
  localparam ANG_W = 16;
  localparam ATAN_IN_W = 24;
  localparam MUL_A_W = 50;
  localparam MUL_B_W = 18;
  localparam PROD_W = MUL_A_W + MUL_B_W;
  localparam Y_W = 24;
  localparam SY_W = 34;
  localparam SXY_W = 42;
  localparam X_W = 8;
  localparam SX_W = 16;
  localparam SXX_W = 24;
  localparam NUM_W = 56;
  localparam DEN_W = 34;
  localparam QUO_W = 22;
  localparam REM_W = NUM_W + 5;
  localparam [15:0] PPM_SCALE = 16'd15625;
  // samples from the centre of a correlation window to its z_k, less half a symbol
  localparam [9:0] ZK_LATENCY = 10'd160;
  // 104 ppm as oscillator frequency times RATIO, the ppm scale being 15625 / 2^42
  localparam signed [PROD_W-1:0] DRIFT_LIMIT = 68'sd29273397578;
  localparam signed [ANG_W+5:0] SEGMENT_TURN = 22'sd65536;

  localparam [1:0] MODE_NONE = 2'd0;
  localparam [1:0] MODE_FINE = 2'd1;
  localparam [1:0] MODE_ACCUM = 2'd2;
  localparam [1:0] MODE_DONE = 2'd3;

  localparam [5:0] ST_IDLE = 6'd0;
  localparam [5:0] ST_QSUM = 6'd1;
  localparam [5:0] ST_DIFF = 6'd2;
  localparam [5:0] ST_COARSE_SET = 6'd4;
  localparam [5:0] ST_ZK = 6'd5;
  localparam [5:0] ST_ZK_SUM = 6'd6;
  localparam [5:0] ST_WAIT = 6'd7;
  localparam [5:0] ST_FINE_SET = 6'd8;
  localparam [5:0] ST_LS_DEN = 6'd9;
  localparam [5:0] ST_LS_SXY = 6'd10;
  localparam [5:0] ST_LS_NUM = 6'd12;
  localparam [5:0] ST_LS_FREQ = 6'd13;
  localparam [5:0] ST_LS_DIV = 6'd14;
  localparam [5:0] ST_LS_PHASE = 6'd15;
  localparam [5:0] ST_LS_SLOPE = 6'd16;
  localparam [5:0] ST_COARSE_RANGE = 6'd3;
  localparam [5:0] ST_ZK_SQ = 6'd21;
  localparam [5:0] ST_LS_SXX = 6'd22;
  localparam [5:0] ST_LS_CENTRE = 6'd23;
  localparam [5:0] ST_LS_OFFSET = 6'd24;
  localparam [5:0] ST_COARSE_CHECK = 6'd25;
  localparam [5:0] ST_FEED = 6'd26;
  localparam [5:0] ST_FIT_ADD = 6'd27;
  localparam [5:0] ST_RATE = 6'd17;
  localparam [5:0] ST_PPM = 6'd18;
  localparam [5:0] ST_PPM_SET = 6'd19;
  localparam [5:0] ST_TRIM = 6'd20;
  localparam [5:0] ST_OFF_START = 6'd28;
  localparam [5:0] ST_OFF_P1 = 6'd29;
  localparam [5:0] ST_OFF_P2 = 6'd30;
  localparam [5:0] ST_OFF_E1 = 6'd31;
  localparam [5:0] ST_OFF_E2 = 6'd32;
  localparam [5:0] ST_OFF_N1 = 6'd33;
  localparam [5:0] ST_OFF_N2 = 6'd34;
  localparam [5:0] ST_OFF_N3 = 6'd35;
  localparam [5:0] ST_OFF_BLOCK = 6'd36;
  localparam [5:0] ST_OFF_W = 6'd37;
  localparam [5:0] ST_OFF_HOLD = 6'd38;

  integer k;

  // shared multiplier, one cycle from operands to product
  reg signed [MUL_A_W-1:0] mul_a;
  reg signed [MUL_B_W-1:0] mul_b;
  reg signed [PROD_W-1:0] mul_p;

  always @(posedge clk) begin
    mul_p <= mul_a * mul_b;
  end

  // reciprocal table, addressed by the step in progress
  reg  [ 8:0] recip_count;
  wire [16:0] recip_mant;
  wire [ 4:0] recip_shift;

  npl_trk_recip u_recip (
      .count   (recip_count),
      .mantissa(recip_mant),
      .shift   (recip_shift)
  );

  wire signed [  MUL_B_W-1:0] recip_b = {1'b0, recip_mant};

  // arctangent
  reg                         atan_start;
  reg         [ATAN_IN_W-1:0] atan_re;
  reg         [ATAN_IN_W-1:0] atan_im;
  wire                        atan_done;
  wire        [    ANG_W-1:0] atan_angle;

  npl_trk_atan #(
      .IN_W (ATAN_IN_W),
      .ANG_W(ANG_W)
  ) u_atan (
      .clk  (clk),
      .rst_n(rst_n),
      .srst (srst),
      .start(atan_start),
      .in_re(atan_re),
      .in_im(atan_im),
      .done (atan_done),
      .angle(atan_angle)
  );

  // captured detection
  reg [4:0] det_bin;
  reg [23:0] det_diff_i;
  reg [23:0] det_diff_q;
  reg [71:0] det_qsum_i;
  reg [71:0] det_qsum_q;
  reg [1:0] quarter;
  reg [ANG_W-1:0] quarter_angle[0:3];
  reg [QSUM_W-1:0] next_qsum_i;
  reg [QSUM_W-1:0] next_qsum_q;

  always @(*) begin
    case (quarter)
      2'd0: begin
        next_qsum_i = det_qsum_i[1*QSUM_W+:QSUM_W];
        next_qsum_q = det_qsum_q[1*QSUM_W+:QSUM_W];
      end
      2'd1: begin
        next_qsum_i = det_qsum_i[2*QSUM_W+:QSUM_W];
        next_qsum_q = det_qsum_q[2*QSUM_W+:QSUM_W];
      end
      default: begin
        next_qsum_i = det_qsum_i[3*QSUM_W+:QSUM_W];
        next_qsum_q = det_qsum_q[3*QSUM_W+:QSUM_W];
      end
    endcase
  end

  // coarse branch choice: quarter sums, then the search bin, then the adjacent-period angle
  wire signed [ANG_W-1:0] quarter_step_1 = $signed(quarter_angle[1] - quarter_angle[0]);
  wire signed [ANG_W-1:0] quarter_step_2 = $signed(quarter_angle[2] - quarter_angle[1]);
  wire signed [ANG_W-1:0] quarter_step_3 = $signed(quarter_angle[3] - quarter_angle[2]);
  wire signed [ANG_W+2:0] quarter_total = {{3{quarter_step_1[ANG_W-1]}}, quarter_step_1[ANG_W-1:0]}
                                        + {{3{quarter_step_2[ANG_W-1]}}, quarter_step_2[ANG_W-1:0]}
                                        + {{3{quarter_step_3[ANG_W-1]}}, quarter_step_3[ANG_W-1:0]};
  wire signed [ANG_W+2:0] quarter_third = (quarter_total >>> 2) + (quarter_total >>> 4) + (quarter_total >>> 6)
                                        + (quarter_total >>> 8) + (quarter_total >>> 10);
  wire signed [ANG_W+5:0] segment_quarter = half_segment ? {{2{quarter_third[ANG_W+2]}}, quarter_third, 1'b0}
                                                         : {{1{quarter_third[ANG_W+2]}}, quarter_third, 2'b00};
  wire signed [ANG_W+5:0] bin_angle = {{6{1'b0}}, det_bin, 11'd0};
  wire signed [ANG_W+5:0] bin_turns = (segment_quarter - bin_angle + 22'sd32768) >>> ANG_W;
  wire signed [ANG_W+5:0] segment_bin = bin_angle + (bin_turns <<< ANG_W);
  wire signed [ANG_W+5:0] diff_angle = {{6{atan_angle[ANG_W-1]}}, atan_angle};
  wire signed [ANG_W+5:0] diff_turns = (segment_bin - diff_angle + 22'sd32768) >>> ANG_W;
  wire signed [ANG_W+5:0] segment_angle = diff_angle + (diff_turns <<< ANG_W);

  // fine estimate over symbols D apart, and the fit of the committed symbols
  reg [1:0] mode;
  reg [3:0] skip_left;
  reg [ANG_W-1:0] ring[0:7];
  reg [3:0] ring_count;
  reg [3:0] pairs;
  reg signed [ANG_W+3:0] fine_sum;
  reg det_strong;
  wire [3:0] fine_d = det_strong ? 4'd2 : fine_d8 ? 4'd8 : 4'd4;
  wire [3:0] fine_m = det_strong ? 4'd1 : 4'd1 << fine_pairs_log2;
  wire signed [ANG_W-1:0] fine_step = $signed(atan_angle - ring[fine_d-1]);
  wire signed [ANG_W+3:0] fine_sum_next = fine_sum + {{4{fine_step[ANG_W-1]}}, fine_step};
  wire signed [ANG_W+3:0] fine_mean = fine_sum_next >>> (det_strong ? 2'd0 : fine_pairs_log2);
  reg [ANG_W-1:0] last_angle;
  reg [ANG_W-1:0] fit_angle;
  reg signed [Y_W-1:0] phase_y;
  wire signed [ANG_W-1:0] unwrap_step = $signed(fit_angle - last_angle);
  wire signed [Y_W-1:0] phase_next = (fit_count == 9'd0) ? {{(Y_W - ANG_W) {fit_angle[ANG_W-1]}}, fit_angle}
                                                          : phase_y + {{(Y_W - ANG_W) {unwrap_step[ANG_W-1]}}, unwrap_step};
  reg signed [SY_W-1:0] sum_y;
  reg signed [SXY_W-1:0] sum_xy;
  reg [SX_W-1:0] sum_x;
  reg [SXX_W-1:0] sum_xx;
  reg [X_W-1:0] symbol_index;
  reg [X_W-1:0] zk_hold_index;
  reg [X_W-1:0] zk_index;
  reg [X_W-1:0] sfd_index;
  reg zk_was_commit;
  reg [PROD_W-1:0] fit_part;
  reg [DEN_W-1:0] fit_den;
  reg [REM_W-1:0] div_rem;
  reg [QUO_W-1:0] div_quo;
  reg [4:0] div_step;
  reg div_neg;
  reg signed [ANG_W+5:0] coarse_angle;
  reg coarse_checked;
  reg [X_W-1:0] fit_x;
  reg [X_W-1:0] fine_last_index;
  reg [3:0] fine_count;
  reg [3:0] feed_left;
  reg [2:0] feed_pos;
  reg [23:0] fine_df;
  reg [7:0] zk_age;
  reg [13:0] ring_span;
  reg [13:0] feed_time;
  reg signed [MUL_A_W-1:0] slope;
  reg signed [23:0] freq_step;
  reg from_fit;
  wire fit_full = from_fit && (fit_count >= {1'b0, fit_min});

  // sample timing loop: blocks of four z_k, each giving the offset of the pulse from the window centre
  localparam OFF_W = 16;
  localparam OFF_S_W = 36;
  localparam OFF_D_W = 12;
  localparam OFF_W_W = 46;
  localparam OFF_NUM_W = 47;
  localparam OFF_REM_W = 48;
  localparam [2:0] OFF_BLOCK = 3'd4;
  // G = 35/64 sample in 2^-8 sample, and the largest correction, one sample
  localparam signed [MUL_B_W-1:0] OFF_GAIN = 18'sd140;
  localparam [9:0] OFF_LIMIT = 10'd256;

  reg [2:0] off_count;
  reg off_first;
  reg [3:0] off_shift;
  reg off_measure;
  reg off_then_fit;
  reg signed [21:0] off_work_di;
  reg signed [21:0] off_work_dq;
  reg signed [21:0] off_work_ni;
  reg signed [21:0] off_work_nq;
  reg signed [9:0] off_work_mid;
  reg signed [OFF_W-1:0] off_zi;
  reg signed [OFF_W-1:0] off_zq;
  reg signed [OFF_W-1:0] off_di;
  reg signed [OFF_W-1:0] off_dq;
  reg signed [OFF_W-1:0] off_ni;
  reg signed [OFF_W-1:0] off_nq;
  reg signed [OFF_S_W-1:0] off_sum_p;
  reg signed [OFF_S_W-1:0] off_sum_e;
  reg [OFF_S_W-1:0] off_sum_z;
  reg signed [OFF_W_W-1:0] off_sum_w;
  reg [31:0] off_energy;
  reg signed [32:0] off_weight;
  // The weight is extended from its own sign. A window whose noise outweighs its peak window
  // turns the weight negative only at the last subtraction.
  wire signed [32:0] off_weight_last = off_weight - {1'b0, mul_p[31:0]};
  reg off_decide;
  reg signed [ANG_W+3:0] off_fine_mean;

  // divider, which runs beside the sequencer
  reg div_run;
  reg div_done;
  reg div_neg_x;
  reg [1:0] div_gain;
  reg [OFF_REM_W-1:0] off_rem;
  reg [OFF_S_W-1:0] off_den;
  reg [9:0] off_quo;
  reg [3:0] off_step;

  function [4:0] leading_one;
    input [21:0] value;
    integer b;
    begin
      leading_one = 5'd0;
      for (b = 0; b < 22; b = b + 1) begin
        if (value[b]) leading_one = b[4:0];
      end
    end
  endfunction

  function signed [OFF_W-1:0] scaled;
    input signed [23:0] value;
    input [3:0] shift;
    reg signed [23:0] moved;
    begin
      moved = value >>> shift;
      if (moved > 24'sd32767) scaled = 16'sd32767;
      else if (moved < -24'sd32768) scaled = -16'sd32768;
      else scaled = moved[OFF_W-1:0];
    end
  endfunction

  wire [21:0] zk_mag_i = atan_re[23] ? -atan_re[21:0] : atan_re[21:0];
  wire [21:0] zk_mag_q = atan_im[23] ? -atan_im[21:0] : atan_im[21:0];
  wire [4:0] zk_lead = leading_one(zk_mag_i | zk_mag_q);
  wire [3:0] off_shift_first = (zk_lead > 5'd10) ? zk_lead[3:0] - 4'd10 : 4'd0;
  wire [3:0] off_shift_use = (off_count == 3'd0) ? off_shift_first : off_shift;
  wire signed [OFF_NUM_W-1:0] off_num = $signed(mul_p[OFF_NUM_W-1:0]) + {off_sum_w[OFF_W_W-1], off_sum_w};
  wire [OFF_REM_W-1:0] off_num_mag = off_num[OFF_NUM_W-1] ? -{{(OFF_REM_W - OFF_NUM_W) {off_num[OFF_NUM_W-1]}}, off_num}
                                                           : {{(OFF_REM_W - OFF_NUM_W) {1'b0}}, off_num};
  wire [OFF_REM_W-1:0] off_den_wide = {{(OFF_REM_W - OFF_S_W) {1'b0}}, off_sum_e[OFF_S_W-1:0]};
  wire off_weak = off_sum_e[OFF_S_W-1] || (off_sum_e[OFF_S_W-1:0] <= {3'd0, off_sum_z[OFF_S_W-1:3]});
  // signal at least 6 dB over the window noise: 5 Se >= 4 Sz
  wire off_strong = ({off_sum_e, 2'b00} + {2'b00, off_sum_e}) >= {off_sum_z, 2'b00};
  wire off_over = off_num_mag >= (off_den_wide << 10);
  wire [OFF_REM_W-1:0] off_trial = {{(OFF_REM_W - OFF_S_W) {1'b0}}, off_den} << off_step;
  wire off_take = off_rem >= off_trial;

  // c = -g ((G Sp + Sw) / Se - x_t) in 2^-8 sample, g of 1, 1/2 or 1/4, clipped to one sample. The target
  // x_t holds the pulse a quarter sample from the window centre toward the peak tap, so that the preamble
  // first path lies near a tap and not between two, where the STS bank taken at another point of the
  // drift can hold it on the other tap.
  localparam signed [OFF_D_W+1:0] OFF_TARGET = -14'sd64;
  wire signed [OFF_D_W+1:0] off_c_full = (div_neg_x ? $signed({4'd0, off_quo}) : -$signed({4'd0, off_quo})) + OFF_TARGET;
  wire signed [OFF_D_W+1:0] off_c_gain = off_c_full >>> div_gain;
  wire signed [OFF_D_W+1:0] off_limit_wide = {{(OFF_D_W - 8) {1'b0}}, OFF_LIMIT};
  wire signed [9:0] off_c = (off_c_gain > off_limit_wide) ? $signed(OFF_LIMIT) :
                            (off_c_gain < -off_limit_wide) ? -$signed(OFF_LIMIT) : off_c_gain[9:0];

  // pending events
  reg det_pending;
  reg zk_pending;
  reg [21:0] zk_hold_i;
  reg [21:0] zk_hold_q;
  reg zk_hold_commit;
  reg [21:0] zk_hold_di;
  reg [21:0] zk_hold_dq;
  reg [9:0] zk_hold_mid;
  reg [21:0] zk_hold_ni;
  reg [21:0] zk_hold_nq;
  reg zk_hold_use;
  reg sfd_pending;

  reg [5:0] state;
  reg [5:0] resume;
  reg [5:0] mul_shift;

  wire [5:0] coarse_shift = {1'b0, recip_shift} + {3'd0, spread_log2} - {5'd0, half_segment};
  wire [5:0] fine_shift = {1'b0, recip_shift} + {3'd0, spread_log2} + (det_strong ? 6'd1 : fine_d8 ? 6'd3 : 6'd2);
  wire [5:0] freq_shift = {1'b0, recip_shift} + {3'd0, spread_log2};
  wire signed [PROD_W-1:0] product = mul_p >>> mul_shift;
  wire ppm_over = (product > 68'sd32767) || (product < -68'sd32768);

  // least-squares slope N Sxy - Sx Sy over N Sxx - Sx^2, by long division of the magnitudes
  wire signed [PROD_W-1:0] fit_num = $signed(fit_part) - mul_p;
  wire [PROD_W-1:0] fit_num_mag = fit_num[PROD_W-1] ? -fit_num : fit_num;
  wire fit_num_over = |fit_num_mag[PROD_W-1:NUM_W-1];
  wire [REM_W-1:0] div_trial_den = {{(REM_W - DEN_W) {1'b0}}, fit_den} << div_step;
  wire div_take = div_rem >= div_trial_den;
  wire [QUO_W-1:0] div_half = {1'b0, div_quo[QUO_W-1:1]} + {{(QUO_W - 1) {1'b0}}, div_quo[0]};
  wire signed [MUL_A_W-1:0] fit_slope_mag = {{(MUL_A_W - QUO_W) {1'b0}}, div_half};
  wire signed [MUL_A_W-1:0] fit_slope_value = div_neg ? -fit_slope_mag : fit_slope_mag;
  wire [X_W+3:0] extrap_index = {4'd0, sfd_index} + {{X_W{1'b0}}, lead};
  wire [X_W-1:0] symbol_index_next = (symbol_index == {X_W{1'b1}}) ? symbol_index : symbol_index + 1'b1;
  wire [9:0] symbol_samples = {3'd0, code_len} << spread_log2;

  // A coarse branch beyond 104 ppm is taken one segment turn nearer zero. The limit leaves 24 ppm above the
  // 80 ppm corner for the error of the adjacent-period angle.
  wire signed [ANG_W+5:0] coarse_turned = mul_p[PROD_W-1] ? coarse_angle + SEGMENT_TURN : coarse_angle - SEGMENT_TURN;
  wire coarse_out_of_range = (mul_p > DRIFT_LIMIT) || (mul_p < -DRIFT_LIMIT);

  // A z_k whose window began before an oscillator change mixes two frequencies. Every z_k that arrives
  // within one symbol and the correlator and peak-window latency of a change is dropped, whatever the
  // phase of the change within the symbol, and ZK_SKIP counts the ones after that.
  localparam [7:0] ZK_SETTLE = 8'd12;
  wire [9:0] symbol_chips = {3'd0, code_len} << spread_log2;
  reg  [7:0] settle_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_left <= 8'd0;
    end else if (freq_load || phase_add) begin
      settle_left <= {1'b0, symbol_chips[9:3]} + {7'd0, |symbol_chips[2:0]} + ZK_SETTLE;
    end else if (settle_left != 8'd0) begin
      settle_left <= settle_left - 8'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zk_age <= 8'd0;
    end else if (zk_vld) begin
      zk_age <= 8'd0;
    end else if (zk_age != 8'hFF) begin
      zk_age <= zk_age + 8'd1;
    end
  end

  always @(*) begin
    case (state)
      ST_LS_CENTRE: recip_count = fit_count;
      default: recip_count = {2'b00, code_len};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      resume     <= ST_IDLE;
      mode       <= MODE_NONE;
      mul_a      <= {MUL_A_W{1'b0}};
      mul_b      <= {MUL_B_W{1'b0}};
      mul_shift  <= 6'd0;
      atan_start <= 1'b0;
      atan_re    <= {ATAN_IN_W{1'b0}};
      atan_im    <= {ATAN_IN_W{1'b0}};
      det_bin    <= 5'd0;
      det_strong <= 1'b0;
      det_diff_i <= 24'd0;
      det_diff_q <= 24'd0;
      det_qsum_i <= 72'd0;
      det_qsum_q <= 72'd0;
      quarter    <= 2'd0;
      for (k = 0; k < 4; k = k + 1) begin
        quarter_angle[k] <= {ANG_W{1'b0}};
      end
      for (k = 0; k < 8; k = k + 1) begin
        ring[k] <= {ANG_W{1'b0}};
      end
      skip_left      <= 4'd0;
      ring_count     <= 4'd0;
      pairs          <= 4'd0;
      fine_sum       <= {(ANG_W + 4) {1'b0}};
      last_angle     <= {ANG_W{1'b0}};
      phase_y        <= {Y_W{1'b0}};
      sum_y          <= {SY_W{1'b0}};
      sum_xy         <= {SXY_W{1'b0}};
      sum_x          <= {SX_W{1'b0}};
      sum_xx         <= {SXX_W{1'b0}};
      symbol_index   <= {X_W{1'b0}};
      zk_hold_index  <= {X_W{1'b0}};
      zk_index       <= {X_W{1'b0}};
      sfd_index      <= {X_W{1'b0}};
      fit_part       <= {PROD_W{1'b0}};
      fit_den        <= {DEN_W{1'b0}};
      div_rem        <= {REM_W{1'b0}};
      div_quo        <= {QUO_W{1'b0}};
      div_step       <= 5'd0;
      div_neg        <= 1'b0;
      coarse_angle   <= {(ANG_W + 6) {1'b0}};
      coarse_checked <= 1'b0;
      fit_angle      <= {ANG_W{1'b0}};
      fit_x          <= {X_W{1'b0}};
      fine_last_index <= {X_W{1'b0}};
      fine_count     <= 4'd0;
      feed_left      <= 4'd0;
      feed_pos       <= 3'd0;
      fine_df        <= 24'd0;
      ring_span      <= 14'd0;
      feed_time      <= 14'd0;
      zk_was_commit  <= 1'b0;
      slope          <= {MUL_A_W{1'b0}};
      freq_step      <= 24'd0;
      from_fit       <= 1'b0;
      det_pending    <= 1'b0;
      zk_pending     <= 1'b0;
      zk_hold_i      <= 22'd0;
      zk_hold_q      <= 22'd0;
      zk_hold_commit <= 1'b0;
      zk_hold_di     <= 22'd0;
      zk_hold_dq     <= 22'd0;
      zk_hold_mid    <= 10'd0;
      zk_hold_ni     <= 22'd0;
      zk_hold_nq     <= 22'd0;
      zk_hold_use    <= 1'b0;
      sfd_pending    <= 1'b0;
      freq_load      <= 1'b0;
      freq_est       <= 24'd0;
      phase_add      <= 1'b0;
      phase_step     <= 32'd0;
      lock_req       <= 1'b0;
      lock_pulse     <= 1'b0;
      ppm_vld        <= 1'b0;
      ppm            <= 16'd0;
      ppm_full       <= 1'b0;
      drift_rate     <= 42'd0;
      adjust_vld     <= 1'b0;
      adjust         <= 42'd0;
      timing_last    <= 8'd0;
      timing_count   <= 4'd0;
      off_count      <= 3'd0;
      off_first      <= 1'b0;
      off_shift      <= 4'd0;
      off_measure    <= 1'b0;
      off_then_fit   <= 1'b0;
      off_work_di    <= 22'd0;
      off_work_dq    <= 22'd0;
      off_work_ni    <= 22'd0;
      off_work_nq    <= 22'd0;
      off_work_mid   <= 10'd0;
      off_zi         <= {OFF_W{1'b0}};
      off_zq         <= {OFF_W{1'b0}};
      off_di         <= {OFF_W{1'b0}};
      off_dq         <= {OFF_W{1'b0}};
      off_ni         <= {OFF_W{1'b0}};
      off_nq         <= {OFF_W{1'b0}};
      off_sum_p      <= {OFF_S_W{1'b0}};
      off_sum_e      <= {OFF_S_W{1'b0}};
      off_sum_z      <= {OFF_S_W{1'b0}};
      off_sum_w      <= {OFF_W_W{1'b0}};
      off_energy     <= 32'd0;
      off_weight     <= 33'd0;
      off_decide     <= 1'b0;
      off_fine_mean  <= {(ANG_W + 4) {1'b0}};
      div_run        <= 1'b0;
      div_done       <= 1'b0;
      div_neg_x      <= 1'b0;
      div_gain       <= 2'd0;
      off_rem        <= {OFF_REM_W{1'b0}};
      off_den        <= {OFF_S_W{1'b0}};
      off_quo        <= 10'd0;
      off_step       <= 4'd0;
      trim_vld       <= 1'b0;
      trim_delta     <= 16'd0;
      fine_done      <= 1'b0;
      zk_missed      <= 1'b0;
      fit_count      <= 9'd0;
      fit_slope      <= 32'd0;
    end else if (srst || idle || (searching && mode != MODE_NONE)) begin
      // a receive that lost its lock searches again from the start frequency
      state       <= ST_IDLE;
      mode        <= MODE_NONE;
      atan_start  <= 1'b0;
      det_pending <= 1'b0;
      zk_pending  <= 1'b0;
      sfd_pending <= 1'b0;
      feed_left   <= 4'd0;
      // the oscillator itself clears on a soft reset, and takes the start frequency in the next idle cycle
      freq_load   <= !srst && (freq_est != freq_init);
      freq_est    <= srst ? 24'd0 : freq_init;
      phase_add   <= 1'b0;
      lock_req    <= 1'b0;
      lock_pulse  <= 1'b0;
      ppm_vld     <= 1'b0;
      ppm_full    <= 1'b0;
      drift_rate  <= 42'd0;
      adjust_vld  <= 1'b0;
      div_run     <= 1'b0;
      div_done    <= 1'b0;
      off_count   <= 3'd0;
      off_sum_p   <= {OFF_S_W{1'b0}};
      off_sum_e   <= {OFF_S_W{1'b0}};
      off_sum_z   <= {OFF_S_W{1'b0}};
      off_sum_w   <= {OFF_W_W{1'b0}};
      off_decide  <= 1'b0;
      trim_vld    <= 1'b0;
      fine_done   <= 1'b0;
      fit_count   <= 9'd0;
      if (srst) begin
        zk_missed <= 1'b0;
      end
    end else begin
      atan_start <= 1'b0;
      freq_load  <= 1'b0;
      phase_add  <= 1'b0;
      lock_req   <= 1'b0;
      lock_pulse <= 1'b0;
      ppm_vld    <= 1'b0;
      trim_vld   <= 1'b0;
      adjust_vld <= 1'b0;

      // events wait while the sequencer is busy
      if (acq_det && searching && mode == MODE_NONE) begin
        det_pending <= 1'b1;
        det_bin     <= acq_det_bin;
        det_strong  <= acq_det_strong;
        det_diff_i  <= acq_det_diff_i;
        det_diff_q  <= acq_det_diff_q;
        det_qsum_i  <= acq_det_qsum_i;
        det_qsum_q  <= acq_det_qsum_q;
      end
      // every symbol since lock has an index, the ones dropped or skipped too
      if (zk_vld && (mode == MODE_FINE || mode == MODE_ACCUM)) begin
        symbol_index <= symbol_index_next;
      end
      // a z_k in the cycle of a frequency load or phase add comes before the settle count starts
      if (zk_vld && (mode == MODE_FINE || mode == MODE_ACCUM) && settle_left == 8'd0 && !freq_load && !phase_add) begin
        if (zk_pending) begin
          zk_missed <= 1'b1;
        end
        zk_pending     <= 1'b1;
        zk_hold_i      <= zk_i;
        zk_hold_q      <= zk_q;
        zk_hold_commit <= zk_commit;
        zk_hold_index  <= symbol_index;
        zk_hold_di     <= zk_diff_i;
        zk_hold_dq     <= zk_diff_q;
        zk_hold_mid    <= drift_mid;
        zk_hold_ni     <= zk_noise_i;
        zk_hold_nq     <= zk_noise_q;
        zk_hold_use    <= zk_split && !window_slip;
      end
      // the last SFD symbol is the newest z_k, whose index the counter may have passed already
      if (sfd_det && mode == MODE_ACCUM) begin
        sfd_pending <= 1'b1;
        sfd_index   <= zk_vld ? symbol_index : symbol_index - {{(X_W - 1) {1'b0}}, 1'b1};
      end

      if (div_run) begin
        if (off_take) begin
          off_rem <= off_rem - off_trial;
          off_quo <= off_quo | (10'd1 << off_step);
        end
        if (off_step == 4'd0) begin
          div_run <= 1'b0;
        end else begin
          off_step <= off_step - 4'd1;
        end
      end
      div_done <= div_run && off_step == 4'd0;
      if (div_done) begin
        adjust_vld   <= 1'b1;
        adjust       <= {off_c[9:0], 32'd0};
        timing_last  <= off_c[9:2];
        timing_count <= (timing_count == 4'hF) ? timing_count : timing_count + 4'd1;
      end

      case (state)
        ST_IDLE: begin
          if (det_pending) begin
            det_pending <= 1'b0;
            quarter     <= 2'd0;
            atan_start  <= 1'b1;
            atan_re     <= {{(ATAN_IN_W - QSUM_W) {det_qsum_i[QSUM_W-1]}}, det_qsum_i[QSUM_W-1:0]};
            atan_im     <= {{(ATAN_IN_W - QSUM_W) {det_qsum_q[QSUM_W-1]}}, det_qsum_q[QSUM_W-1:0]};
            state       <= ST_QSUM;
          end else if (feed_left != 4'd0) begin
            mul_a     <= {{(MUL_A_W - 24) {fine_df[23]}}, fine_df};
            mul_b     <= {4'd0, feed_time};
            mul_shift <= 6'd16;
            resume    <= ST_FEED;
            state     <= ST_WAIT;
          end else if (sfd_pending) begin
            sfd_pending <= 1'b0;
            mode        <= MODE_DONE;
            if (ls_en && fit_count >= 9'd3) begin
              mul_a     <= {{(MUL_A_W - SXX_W) {1'b0}}, sum_xx};
              mul_b     <= {9'd0, fit_count};
              mul_shift <= 6'd0;
              resume    <= ST_LS_SXX;
              state     <= ST_WAIT;
            end
          end else if (zk_pending) begin
            zk_pending    <= 1'b0;
            zk_was_commit <= zk_hold_commit;
            zk_index      <= zk_hold_index;
            off_work_di   <= zk_hold_di;
            off_work_dq   <= zk_hold_dq;
            off_work_mid  <= zk_hold_mid;
            off_work_ni   <= zk_hold_ni;
            off_work_nq   <= zk_hold_nq;
            off_measure   <= zk_hold_use;
            atan_start    <= 1'b1;
            atan_re       <= {{2{zk_hold_i[21]}}, zk_hold_i};
            atan_im       <= {{2{zk_hold_q[21]}}, zk_hold_q};
            state         <= ST_ZK;
          end
        end

        ST_WAIT: begin
          state <= resume;
        end

        ST_QSUM: begin
          if (atan_done) begin
            quarter_angle[quarter] <= atan_angle;
            atan_start <= 1'b1;
            if (quarter == 2'd3) begin
              atan_re <= det_diff_i;
              atan_im <= det_diff_q;
              state   <= ST_DIFF;
            end else begin
              quarter <= quarter + 2'd1;
              atan_re <= {{(ATAN_IN_W - QSUM_W) {next_qsum_i[QSUM_W-1]}}, next_qsum_i};
              atan_im <= {{(ATAN_IN_W - QSUM_W) {next_qsum_q[QSUM_W-1]}}, next_qsum_q};
            end
          end
        end

        ST_DIFF: begin
          if (atan_done) begin
            coarse_angle   <= segment_angle;
            coarse_checked <= 1'b0;
            mul_a          <= {{(MUL_A_W - ANG_W - 22) {segment_angle[ANG_W+5]}}, segment_angle, 16'd0};
            mul_b          <= recip_b;
            mul_shift      <= coarse_shift;
            resume         <= ST_COARSE_CHECK;
            state          <= ST_WAIT;
          end
        end

        // range check of the branch: the frequency times RATIO against the ppm limit
        ST_COARSE_CHECK: begin
          freq_step <= product[23:0];
          mul_a     <= {{(MUL_A_W - 24) {product[23]}}, product[23:0]};
          mul_b     <= {2'b00, ratio};
          mul_shift <= 6'd0;
          resume    <= ST_COARSE_RANGE;
          state     <= ST_WAIT;
        end

        ST_COARSE_RANGE: begin
          if (coarse_out_of_range && !coarse_checked) begin
            coarse_angle   <= coarse_turned;
            coarse_checked <= 1'b1;
            mul_a          <= {{(MUL_A_W - ANG_W - 22) {coarse_turned[ANG_W+5]}}, coarse_turned, 16'd0};
            mul_b          <= recip_b;
            mul_shift      <= coarse_shift;
            resume         <= ST_COARSE_CHECK;
            state          <= ST_WAIT;
          end else begin
            state <= ST_COARSE_SET;
          end
        end

        ST_COARSE_SET: begin
          freq_est   <= freq_step;
          freq_load  <= 1'b1;
          lock_req   <= 1'b1;
          mode       <= MODE_FINE;
          skip_left  <= det_strong ? 4'd0 : zk_skip;
          ring_count <= 4'd0;
          pairs      <= 4'd0;
          fine_sum   <= {(ANG_W + 4) {1'b0}};
          fine_count <= 4'd0;
          ring_span  <= 14'd0;
          symbol_index <= {X_W{1'b0}};
          from_fit   <= 1'b0;
          off_count  <= 3'd0;
          off_first  <= 1'b1;
          off_sum_p  <= {OFF_S_W{1'b0}};
          off_sum_e  <= {OFF_S_W{1'b0}};
          off_sum_z  <= {OFF_S_W{1'b0}};
          off_sum_w  <= {OFF_W_W{1'b0}};
          div_run    <= 1'b0;
          div_done   <= 1'b0;
          timing_count <= 4'd0;
          state      <= ST_RATE;
        end

        ST_ZK: begin
          if (atan_done) begin
            state <= ST_IDLE;
            if (skip_left != 4'd0) begin
              skip_left <= skip_left - 4'd1;
            end else if (mode == MODE_FINE) begin
              for (k = 1; k < 8; k = k + 1) begin
                ring[k] <= ring[k-1];
              end
              ring[0] <= atan_angle;
              fine_last_index <= zk_index;
              if (fine_count != 4'd8) begin
                fine_count <= fine_count + 4'd1;
                ring_span  <= (fine_count == 4'd0) ? 14'd0 : ring_span + {4'd0, symbol_samples};
              end
              if (ring_count < fine_d) begin
                ring_count <= ring_count + 4'd1;
                off_then_fit <= 1'b0;
                if (off_measure) begin
                  state <= ST_OFF_START;
                end
              end else begin
                fine_sum <= fine_sum_next;
                pairs    <= pairs + 4'd1;
                off_then_fit <= 1'b0;
                off_fine_mean <= fine_mean;
                if (pairs + 4'd1 == fine_m && off_count >= 3'd2) begin
                  off_decide <= 1'b1;
                  mul_a      <= {{(MUL_A_W - OFF_S_W) {off_sum_p[OFF_S_W-1]}}, off_sum_p};
                  mul_b      <= OFF_GAIN;
                  resume     <= ST_OFF_BLOCK;
                  state      <= ST_WAIT;
                end else if (pairs + 4'd1 == fine_m) begin
                  mul_a     <= {{(MUL_A_W - ANG_W - 20) {fine_mean[ANG_W+3]}}, fine_mean, 16'd0};
                  mul_b     <= recip_b;
                  mul_shift <= fine_shift;
                  resume    <= ST_FINE_SET;
                  state     <= ST_WAIT;
                end else if (off_measure) begin
                  state <= ST_OFF_START;
                end
              end
            end else if (mode == MODE_ACCUM) begin
              if (zk_was_commit) begin
                fit_angle <= atan_angle;
                fit_x     <= zk_index;
              end
              // The SFD decision comes after the last SFD symbol was committed, so that symbol leaves the fit.
              if (zk_was_commit && !(sfd_pending && zk_index == sfd_index)) begin
                state <= ST_FIT_ADD;
              end
            end
          end
        end

        // timing loop: seven products a z_k, then the numerator of the block
        ST_OFF_START: begin
          off_shift <= off_shift_use;
          off_zi    <= scaled(atan_re, off_shift_use);
          off_zq    <= scaled(atan_im, off_shift_use);
          off_di    <= scaled({{2{off_work_di[21]}}, off_work_di}, off_shift_use);
          off_dq    <= scaled({{2{off_work_dq[21]}}, off_work_dq}, off_shift_use);
          off_ni    <= scaled({{2{off_work_ni[21]}}, off_work_ni}, off_shift_use);
          off_nq    <= scaled({{2{off_work_nq[21]}}, off_work_nq}, off_shift_use);
          state     <= ST_OFF_P1;
        end

        ST_OFF_P1: begin
          mul_a     <= {{(MUL_A_W - OFF_W) {off_zi[OFF_W-1]}}, off_zi};
          mul_b     <= {{(MUL_B_W - OFF_W) {off_di[OFF_W-1]}}, off_di};
          mul_shift <= 6'd0;
          resume    <= ST_OFF_P2;
          state     <= ST_WAIT;
        end

        ST_OFF_P2: begin
          off_sum_p <= off_sum_p + {{(OFF_S_W - 32) {mul_p[31]}}, mul_p[31:0]};
          mul_a     <= {{(MUL_A_W - OFF_W) {off_zq[OFF_W-1]}}, off_zq};
          mul_b     <= {{(MUL_B_W - OFF_W) {off_dq[OFF_W-1]}}, off_dq};
          resume    <= ST_OFF_E1;
          state     <= ST_WAIT;
        end

        ST_OFF_E1: begin
          off_sum_p <= off_sum_p + {{(OFF_S_W - 32) {mul_p[31]}}, mul_p[31:0]};
          mul_a     <= {{(MUL_A_W - OFF_W) {off_zi[OFF_W-1]}}, off_zi};
          mul_b     <= {{(MUL_B_W - OFF_W) {off_zi[OFF_W-1]}}, off_zi};
          resume    <= ST_OFF_E2;
          state     <= ST_WAIT;
        end

        ST_OFF_E2: begin
          off_energy <= mul_p[31:0];
          mul_a      <= {{(MUL_A_W - OFF_W) {off_zq[OFF_W-1]}}, off_zq};
          mul_b      <= {{(MUL_B_W - OFF_W) {off_zq[OFF_W-1]}}, off_zq};
          resume     <= ST_OFF_N1;
          state      <= ST_WAIT;
        end

        ST_OFF_N1: begin
          off_sum_z  <= off_sum_z + {{(OFF_S_W - 32) {1'b0}}, off_energy + mul_p[31:0]};
          off_sum_e  <= off_sum_e + {{(OFF_S_W - 32) {1'b0}}, off_energy + mul_p[31:0]};
          off_weight <= {1'b0, off_energy + mul_p[31:0]};
          mul_a      <= {{(MUL_A_W - OFF_W) {off_ni[OFF_W-1]}}, off_ni};
          mul_b      <= {{(MUL_B_W - OFF_W) {off_ni[OFF_W-1]}}, off_ni};
          resume     <= ST_OFF_N2;
          state      <= ST_WAIT;
        end

        ST_OFF_N2: begin
          off_sum_e  <= off_sum_e - {{(OFF_S_W - 32) {1'b0}}, mul_p[31:0]};
          off_weight <= off_weight - {1'b0, mul_p[31:0]};
          mul_a     <= {{(MUL_A_W - OFF_W) {off_nq[OFF_W-1]}}, off_nq};
          mul_b     <= {{(MUL_B_W - OFF_W) {off_nq[OFF_W-1]}}, off_nq};
          resume    <= ST_OFF_N3;
          state     <= ST_WAIT;
        end

        ST_OFF_N3: begin
          off_sum_e  <= off_sum_e - {{(OFF_S_W - 32) {1'b0}}, mul_p[31:0]};
          off_weight <= off_weight_last;
          mul_a      <= {{(MUL_A_W - 33) {off_weight_last[32]}}, off_weight_last};
          mul_b      <= {{(MUL_B_W - 10) {off_work_mid[9]}}, off_work_mid};
          resume     <= ST_OFF_W;
          state      <= ST_WAIT;
        end

        ST_OFF_W: begin
          off_sum_w <= off_sum_w + $signed(mul_p[OFF_W_W-1:0]);
          if (off_count + 3'd1 == OFF_BLOCK) begin
            mul_a  <= {{(MUL_A_W - OFF_S_W) {off_sum_p[OFF_S_W-1]}}, off_sum_p};
            mul_b  <= OFF_GAIN;
            resume <= ST_OFF_BLOCK;
            state  <= ST_WAIT;
          end else begin
            off_count <= off_count + 3'd1;
            state     <= off_then_fit ? ST_FIT_ADD : ST_IDLE;
          end
        end

        // The division of the block runs beside the sequencer. A weak block makes no correction, and the
        // fine decision that closed a short block follows.
        ST_OFF_BLOCK: begin
          off_count  <= 3'd0;
          off_sum_p  <= {OFF_S_W{1'b0}};
          off_sum_e  <= {OFF_S_W{1'b0}};
          off_sum_z  <= {OFF_S_W{1'b0}};
          off_sum_w  <= {OFF_W_W{1'b0}};
          if (!off_weak) begin
            div_run   <= 1'b1;
            div_neg_x <= off_num[OFF_NUM_W-1];
            div_gain  <= !off_first ? 2'd2 : off_strong ? 2'd0 : 2'd1;
            off_first <= 1'b0;
            off_rem   <= off_over ? {OFF_REM_W{1'b0}} : off_num_mag;
            off_den   <= off_sum_e;
            off_quo   <= off_over ? 10'h3FF : 10'd0;
            off_step  <= 4'd9;
          end
          if (off_decide) begin
            state <= ST_OFF_HOLD;
          end else begin
            state <= off_then_fit ? ST_FIT_ADD : ST_IDLE;
          end
        end

        // The lock waits for the correction of a block that the fine decision closed, so that its slips come
        // before the accumulation and not inside a committed symbol.
        ST_OFF_HOLD: begin
          if (!div_run && !div_done) begin
            off_decide <= 1'b0;
            mul_a      <= {{(MUL_A_W - ANG_W - 20) {off_fine_mean[ANG_W+3]}}, off_fine_mean, 16'd0};
            mul_b      <= recip_b;
            mul_shift  <= fine_shift;
            resume     <= ST_FINE_SET;
            state      <= ST_WAIT;
          end
        end

        // fine-stage angles enter the fit oldest first, ahead of the committed symbols
        ST_FEED: begin
          fit_angle <= ring[feed_pos] + product[ANG_W-1:0];
          fit_x     <= fine_last_index - {{(X_W - 3) {1'b0}}, feed_pos};
          feed_left <= feed_left - 4'd1;
          feed_pos  <= feed_pos - 3'd1;
          feed_time <= feed_time - {4'd0, symbol_samples};
          state     <= ST_FIT_ADD;
        end

        ST_FIT_ADD: begin
          if (fit_count != 9'd256) begin
            last_angle <= fit_angle;
            phase_y    <= phase_next;
            sum_y      <= sum_y + {{(SY_W - Y_W) {phase_next[Y_W-1]}}, phase_next};
            sum_x      <= sum_x + {{(SX_W - X_W) {1'b0}}, fit_x};
            mul_a      <= {{(MUL_A_W - Y_W) {phase_next[Y_W-1]}}, phase_next};
            mul_b      <= {{(MUL_B_W - X_W) {1'b0}}, fit_x};
            mul_shift  <= 6'd0;
            resume     <= ST_ZK_SUM;
            state      <= ST_WAIT;
          end else begin
            state <= ST_IDLE;
          end
        end

        ST_ZK_SUM: begin
          sum_xy <= sum_xy + mul_p[SXY_W-1:0];
          mul_a  <= {{(MUL_A_W - X_W) {1'b0}}, fit_x};
          mul_b  <= {{(MUL_B_W - X_W) {1'b0}}, fit_x};
          resume <= ST_ZK_SQ;
          state  <= ST_WAIT;
        end

        ST_ZK_SQ: begin
          sum_xx    <= sum_xx + mul_p[SXX_W-1:0];
          fit_count <= fit_count + 9'd1;
          state     <= ST_IDLE;
        end

        ST_FINE_SET: begin
          freq_est    <= freq_est + product[23:0];
          freq_load   <= 1'b1;
          lock_pulse  <= 1'b1;
          fine_done   <= 1'b1;
          mode        <= MODE_ACCUM;
          skip_left   <= zk_skip;
          fine_df      <= product[23:0];
          feed_left    <= fine_count;
          feed_pos     <= fine_count[2:0] - 3'd1;
          feed_time    <= ring_span + {3'd0, zk_age, 3'd0} + 14'd8 + {5'd0, symbol_samples[9:1]} + {4'd0, ZK_LATENCY};
          fit_count    <= 9'd0;
          sum_y        <= {SY_W{1'b0}};
          sum_xy       <= {SXY_W{1'b0}};
          sum_x        <= {SX_W{1'b0}};
          sum_xx       <= {SXX_W{1'b0}};
          from_fit     <= 1'b0;
          state       <= ST_RATE;
        end

        // slope in 2^-20 turn per symbol, with the symbol index since lock as abscissa
        ST_LS_SXX: begin
          fit_part <= mul_p;
          mul_a    <= {{(MUL_A_W - SX_W) {1'b0}}, sum_x};
          mul_b    <= {{(MUL_B_W - SX_W) {1'b0}}, sum_x};
          resume   <= ST_LS_DEN;
          state    <= ST_WAIT;
        end

        ST_LS_DEN: begin
          fit_den <= fit_part[DEN_W-1:0] - mul_p[DEN_W-1:0];
          mul_a   <= {{(MUL_A_W - SXY_W) {sum_xy[SXY_W-1]}}, sum_xy};
          mul_b   <= {9'd0, fit_count};
          resume  <= ST_LS_SXY;
          state   <= ST_WAIT;
        end

        ST_LS_SXY: begin
          fit_part <= mul_p;
          mul_a    <= {{(MUL_A_W - SY_W) {sum_y[SY_W-1]}}, sum_y};
          mul_b    <= {{(MUL_B_W - SX_W) {1'b0}}, sum_x};
          resume   <= ST_LS_NUM;
          state    <= ST_WAIT;
        end

        // the quotient is taken in 2^-21 turn and rounded
        ST_LS_NUM: begin
          div_neg  <= fit_num[PROD_W-1];
          div_rem  <= fit_num_over ? {REM_W{1'b1}} : {fit_num_mag[REM_W-6:0], 5'd0};
          div_quo  <= {QUO_W{1'b0}};
          div_step <= QUO_W - 1;
          state    <= ST_LS_DIV;
        end

        ST_LS_DIV: begin
          div_quo <= {div_quo[QUO_W-2:0], div_take};
          if (div_take) begin
            div_rem <= div_rem - div_trial_den;
          end
          if (div_step == 5'd0) begin
            state <= ST_LS_SLOPE;
          end else begin
            div_step <= div_step - 5'd1;
          end
        end

        ST_LS_SLOPE: begin
          slope     <= fit_slope_value;
          fit_slope <= fit_slope_value[31:0];
          mul_a     <= fit_slope_value <<< 12;
          mul_b     <= recip_b;
          mul_shift <= freq_shift;
          resume    <= ST_LS_FREQ;
          state     <= ST_WAIT;
        end

        ST_LS_FREQ: begin
          freq_step <= product[23:0];
          mul_a     <= {{(MUL_A_W - X_W - 4) {1'b0}}, extrap_index};
          mul_b     <= {9'd0, fit_count};
          mul_shift <= 6'd0;
          resume    <= ST_LS_CENTRE;
          state     <= ST_WAIT;
        end

        // distance from the centre of the fit to the extrapolation point, 2^-4 symbol
        ST_LS_CENTRE: begin
          mul_a     <= mul_p[MUL_A_W-1:0] - {{(MUL_A_W - SX_W) {1'b0}}, sum_x};
          mul_b     <= recip_b;
          mul_shift <= {1'b0, recip_shift} - 6'd4;
          resume    <= ST_LS_OFFSET;
          state     <= ST_WAIT;
        end

        ST_LS_OFFSET: begin
          mul_a     <= slope;
          mul_b     <= product[MUL_B_W-1:0];
          mul_shift <= 6'd4;
          resume    <= ST_LS_PHASE;
          state     <= ST_WAIT;
        end

        // The phase step is the drift from the centre of the fit only, so the STS and data
        // keep the phase of the preamble CIR that the rake weights come from.
        ST_LS_PHASE: begin
          freq_est   <= freq_est + freq_step;
          freq_load  <= 1'b1;
          phase_add  <= 1'b1;
          phase_step <= {product[19:0], 12'd0};
          from_fit   <= 1'b1;
          state      <= ST_RATE;
        end

        // clock offset: per-cycle drift, then ppm
        ST_RATE: begin
          mul_a     <= {{(MUL_A_W - 24) {freq_est[23]}}, freq_est};
          mul_b     <= {2'b00, ratio};
          mul_shift <= 6'd0;
          resume    <= ST_PPM;
          state     <= ST_WAIT;
        end

        ST_PPM: begin
          drift_rate <= mul_p[46:5];
          mul_a      <= mul_p[MUL_A_W-1:0];
          mul_b      <= {2'b00, PPM_SCALE};
          mul_shift  <= 6'd34;
          resume     <= ST_PPM_SET;
          state      <= ST_WAIT;
        end

        // only an estimate from a fit of at least FIT_MIN z_k counts as full and moves the trim
        ST_PPM_SET: begin
          ppm      <= ppm_over ? {product[PROD_W-1], {15{~product[PROD_W-1]}}} : product[15:0];
          ppm_vld  <= 1'b1;
          ppm_full <= fit_full;
          if (fit_full) begin
            mul_a     <= {{(MUL_A_W - 16) {product[15]}}, product[15:0]};
            mul_b     <= {{2{trim_gain[15]}}, trim_gain};
            mul_shift <= 6'd16;
            resume    <= ST_TRIM;
            state     <= ST_WAIT;
          end else begin
            state <= ST_IDLE;
          end
        end

        ST_TRIM: begin
          trim_delta <= product[15:0];
          trim_vld   <= 1'b1;
          state      <= ST_IDLE;
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
