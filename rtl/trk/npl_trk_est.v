module npl_trk_est (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        idle,
    input  wire        searching,
    input  wire [ 6:0] code_len,
    input  wire [ 2:0] spread_log2,
    input  wire        long_preamble,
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
    output wire [ 1:0] ppm_src,
    output reg  [41:0] drift_rate,
    output wire        adjust_vld,
    output wire [41:0] adjust,
    output wire [ 7:0] timing_last,
    output wire [ 3:0] timing_count,
    output reg         trim_vld,
    output reg  [15:0] trim_delta,
    output reg         fine_done,
    output wire        zk_missed,
    output wire [ 8:0] fit_count,
    output wire [31:0] fit_slope
);

  `include "npl_defs.vh"

  localparam QSUM_W = 18;
  localparam ANG_W = 16;
  localparam ATAN_IN_W = 24;
  localparam MUL_A_W = 50;
  localparam MUL_B_W = 18;
  localparam PROD_W = MUL_A_W + MUL_B_W;
  localparam X_W = 8;
  localparam [15:0] PPM_SCALE = 16'd15625;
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
  localparam [5:0] ST_WAIT = 6'd7;
  localparam [5:0] ST_FINE_SET = 6'd8;
  localparam [5:0] ST_COARSE_RANGE = 6'd3;
  localparam [5:0] ST_COARSE_CHECK = 6'd25;
  localparam [5:0] ST_FEED = 6'd26;
  localparam [5:0] ST_FIT_ADD = 6'd27;
  localparam [5:0] ST_SOLVE = 6'd9;
  localparam [5:0] ST_APPLY = 6'd11;
  localparam [5:0] ST_RATE = 6'd17;
  localparam [5:0] ST_PPM = 6'd18;
  localparam [5:0] ST_PPM_SET = 6'd19;
  localparam [5:0] ST_TRIM = 6'd20;
  localparam [5:0] ST_FINE_PART = 6'd10;

  reg [5:0] state;
  reg [5:0] resume;
  reg [5:0] mul_shift;
  reg [1:0] mode;

  // shared multiplier, one cycle from operands to product
  reg signed [MUL_A_W-1:0] mul_a;
  reg signed [MUL_B_W-1:0] mul_b;
  reg signed [PROD_W-1:0] mul_p;

  // the timing loop and the fit drive the operands while the sequencer waits for them
  wire [35:0] timing_mul_a;
  wire [17:0] timing_mul_b;
  wire timing_owns;
  wire [MUL_A_W-1:0] fit_mul_a;
  wire [MUL_B_W-1:0] fit_mul_b;
  wire fit_owns;
  wire [MUL_A_W-1:0] solve_mul_a;
  wire [MUL_B_W-1:0] solve_mul_b;
  wire solve_owns;
  wire signed [MUL_A_W-1:0] mul_in_a = timing_owns ? {{(MUL_A_W - 36) {timing_mul_a[35]}}, timing_mul_a}
                                     : fit_owns ? fit_mul_a : solve_owns ? solve_mul_a : mul_a;
  wire signed [MUL_B_W-1:0] mul_in_b = timing_owns ? timing_mul_b : fit_owns ? fit_mul_b
                                     : solve_owns ? solve_mul_b : mul_b;

  always @(posedge clk) begin
    mul_p <= mul_in_a * mul_in_b;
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

  // in accumulation the z_k input owns the arctangent
  wire                        angle_feed = (mode == MODE_ACCUM);
  wire                        zk_atan_go;
  wire        [         21:0] zk_atan_i;
  wire        [         21:0] zk_atan_q;

  npl_trk_atan #(
      .IN_W (ATAN_IN_W),
      .ANG_W(ANG_W)
  ) u_atan (
      .clk  (clk),
      .rst_n(rst_n),
      .srst (srst),
      .start(angle_feed ? zk_atan_go : atan_start),
      .in_re(angle_feed ? {{2{zk_atan_i[21]}}, zk_atan_i} : atan_re),
      .in_im(angle_feed ? {{2{zk_atan_q[21]}}, zk_atan_q} : atan_im),
      .done (atan_done),
      .angle(atan_angle)
  );

  // captured detection and the coarse branch
  wire                    det_strong;
  wire        [     23:0] det_diff_i;
  wire        [     23:0] det_diff_q;
  wire        [QSUM_W-1:0] first_qsum_i;
  wire        [QSUM_W-1:0] first_qsum_q;
  wire        [QSUM_W-1:0] next_qsum_i;
  wire        [QSUM_W-1:0] next_qsum_q;
  wire        [      1:0] quarter;
  wire signed [ANG_W+5:0] segment_angle;

  // fine estimate over symbols D apart, and the fit of the committed symbols
  reg [3:0] skip_left;
  wire [2:0] timing_length;
  wire [3:0] skip_set;
  wire timing_open;
  wire fine_deadline;
  wire fine_taken;
  wire pairs_any;
  wire last_pair;
  wire signed [ANG_W+3:0] fine_sum;
  wire signed [ANG_W+3:0] fine_mean;
  wire [17:0] pair_recip;
  wire [5:0] fine_d_log2;
  wire feeding;
  wire [23:0] fine_df;
  wire [13:0] feed_time;
  wire [ANG_W-1:0] feed_angle;
  wire [X_W-1:0] feed_index;
  reg [ANG_W-1:0] fit_angle;
  wire [X_W-1:0] symbol_index;
  wire [X_W-1:0] zk_hold_index;
  reg [X_W-1:0] zk_index;
  reg [X_W-1:0] sfd_index;
  reg signed [ANG_W+5:0] coarse_angle;
  reg coarse_checked;
  reg [X_W-1:0] fit_x;
  wire [7:0] zk_age;
  reg signed [23:0] freq_step;
  reg from_fit;
  reg report;
  reg final_apply;
  reg solve_start;
  reg [8:0] stepped_count;
  wire fit_full = from_fit && (fit_count >= {1'b0, fit_min});

  reg zk_was_slip;

  assign ppm_src = from_fit ? NPL_PPM_SRC_FIT : fine_taken ? NPL_PPM_SRC_FINE : NPL_PPM_SRC_COARSE;

  // pending events
  reg det_pending;
  wire zk_pending;
  wire [21:0] zk_hold_i;
  wire [21:0] zk_hold_q;
  wire [21:0] zk_hold_di;
  wire [21:0] zk_hold_dq;
  wire [9:0] zk_hold_mid;
  wire [21:0] zk_hold_ni;
  wire [21:0] zk_hold_nq;
  wire zk_hold_use;
  wire zk_hold_slip;
  wire zk_hold_split;
  reg sfd_pending;
  wire angle_vld;
  wire [ANG_W-1:0] angle_value;
  wire [X_W-1:0] angle_index;
  wire [7:0] angle_age;
  wire zk_backlog;
  wire [X_W-1:0] zk_backlog_index;


  wire [5:0] coarse_shift = {1'b0, recip_shift} + {3'd0, spread_log2} - {5'd0, half_segment};
  wire [5:0] fine_shift = {1'b0, recip_shift} + {3'd0, spread_log2} + fine_d_log2;
  wire signed [PROD_W-1:0] product = mul_p >>> mul_shift;
  wire ppm_over = (product > 68'sd32767) || (product < -68'sd32768);
  wire [15:0] trim_round = mul_p[31:16] + {15'd0, mul_p[15]};

  wire [9:0] symbol_samples = {3'd0, code_len} << spread_log2;
  wire diff_only = (symbol_samples <= 10'd248);

  // A coarse branch beyond 104 ppm is taken one segment turn nearer zero. The limit leaves 24 ppm above the
  // 80 ppm corner for the error of the adjacent-period angle.
  wire signed [ANG_W+5:0] coarse_turned = mul_p[PROD_W-1] ? coarse_angle + SEGMENT_TURN : coarse_angle - SEGMENT_TURN;
  wire coarse_out_of_range = (mul_p > DRIFT_LIMIT) || (mul_p < -DRIFT_LIMIT);

  wire solve_recip_fit;
  wire step_due;
  wire fit_done;
  wire solve_done;
  wire [23:0] solve_freq_step;
  wire [31:0] solve_phase_step;

  always @(*) begin
    recip_count = solve_recip_fit ? fit_count : {2'b00, code_len};
  end

  // sample timing loop
  wire       timing_running;
  wire       timing_block_done;
  reg        angle_ready;
  reg        zk_in_block;
  wire       zk_take = (state == ST_IDLE) && !det_pending && !feeding && !sfd_pending && !step_due
                     && zk_pending;
  // A z_k is decided once its angle is ready and its timing products, which run beside the angle, are done.
  wire       zk_decide = (state == ST_ZK) && (atan_done || angle_ready) && !timing_running;
  wire       zk_fine_step = zk_decide && skip_left == 4'd0 && mode == MODE_FINE;
  // a lock phase of one timing block pairs during the block, and the others after their blocks
  wire       single_block = det_strong || fine_pairs_log2 == 2'd0;
  wire       block_open = single_block ? !timing_block_done : timing_open;
  wire       timing_measure = zk_take && skip_left == 4'd0 && mode == MODE_FINE && zk_hold_use && block_open;
  wire       zk_paired = zk_fine_step && (single_block || !zk_in_block);
  // a pair takes only z_k one index apart, so a z_k lost in the hold register restarts the ring
  reg        ring_open;
  reg [X_W-1:0] ring_index;
  wire       ring_gap = ring_open && (zk_index != ring_index + {{(X_W - 1) {1'b0}}, 1'b1});
  wire       zk_push = zk_paired && !zk_was_slip && !ring_gap;
  wire       timing_block_end;
  // The SFD solve waits for the angles of every committed z_k before the last SFD symbol, and a step
  // count reached after the decision starts no step.
  wire       sfd_go = sfd_pending && !(zk_backlog && zk_backlog_index < sfd_index);
  wire       step_go = step_due && !sfd_pending;
  wire       angle_take = (state == ST_IDLE) && !det_pending && !feeding && !sfd_go && !step_go && angle_feed
                        && angle_vld;
  wire       seq_clear = srst || idle || (searching && mode != MODE_NONE);
  wire       timing_busy;
  assign     timing_owns = timing_running;

  npl_trk_branch u_branch (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (acq_det && searching && mode == MODE_NONE && !seq_clear),
      .acq_det_strong(acq_det_strong),
      .acq_det_bin   (acq_det_bin),
      .acq_det_diff_i(acq_det_diff_i),
      .acq_det_diff_q(acq_det_diff_q),
      .acq_det_qsum_i(acq_det_qsum_i),
      .acq_det_qsum_q(acq_det_qsum_q),
      .half_segment  (half_segment),
      .diff_only     (diff_only),
      .quarter_clear (!seq_clear && state == ST_IDLE && det_pending),
      .quarter_take  (!seq_clear && state == ST_QSUM && atan_done),
      .angle         (atan_angle),
      .det_strong    (det_strong),
      .det_diff_i    (det_diff_i),
      .det_diff_q    (det_diff_q),
      .first_qsum_i  (first_qsum_i),
      .first_qsum_q  (first_qsum_q),
      .next_qsum_i   (next_qsum_i),
      .next_qsum_q   (next_qsum_q),
      .quarter       (quarter),
      .segment_angle (segment_angle)
  );

  // z_k input, held while the sequencer is busy
  npl_trk_zkin u_zkin (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .clear         (seq_clear),
      .tracking      (mode == MODE_FINE || mode == MODE_ACCUM),
      .accumulating  (angle_feed),
      .restart       (state == ST_COARSE_SET),
      .take          (zk_take),
      .osc_change    (freq_load || phase_add),
      .step_load     (phase_add && angle_feed),
      .symbol_samples(symbol_samples),
      .zk_vld        (zk_vld),
      .zk_i          (zk_i),
      .zk_q          (zk_q),
      .zk_commit     (zk_commit),
      .zk_diff_i     (zk_diff_i),
      .zk_diff_q     (zk_diff_q),
      .zk_noise_i    (zk_noise_i),
      .zk_noise_q    (zk_noise_q),
      .zk_split      (zk_split),
      .drift_mid     (drift_mid),
      .window_slip   (window_slip),
      .pending       (zk_pending),
      .missed        (zk_missed),
      .hold_i        (zk_hold_i),
      .hold_q        (zk_hold_q),
      .hold_index    (zk_hold_index),
      .hold_di       (zk_hold_di),
      .hold_dq       (zk_hold_dq),
      .hold_mid      (zk_hold_mid),
      .hold_ni       (zk_hold_ni),
      .hold_nq       (zk_hold_nq),
      .hold_use      (zk_hold_use),
      .hold_slip     (zk_hold_slip),
      .hold_split    (zk_hold_split),
      .symbol_index  (symbol_index),
      .zk_age        (zk_age),
      .atan_go       (zk_atan_go),
      .atan_i        (zk_atan_i),
      .atan_q        (zk_atan_q),
      .atan_done     (atan_done),
      .atan_angle    (atan_angle),
      .angle_take    (angle_take),
      .angle_vld     (angle_vld),
      .angle_value   (angle_value),
      .angle_index   (angle_index),
      .angle_age     (angle_age),
      .backlog       (zk_backlog),
      .backlog_index (zk_backlog_index)
  );

  npl_trk_timing u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (seq_clear),
      .restart     (state == ST_COARSE_SET),
      .zk_take     (zk_take),
      .zk_diff_i   (zk_hold_di),
      .zk_diff_q   (zk_hold_dq),
      .zk_noise_i  (zk_hold_ni),
      .zk_noise_q  (zk_hold_nq),
      .zk_mid      (zk_hold_mid),
      .z_re        (atan_re),
      .z_im        (atan_im),
      .measure     (timing_measure),
      .length      (timing_length),
      .defer       (single_block),
      .locking     (lock_pulse),
      .mul_p       (mul_p[46:0]),
      .mul_a       (timing_mul_a),
      .mul_b       (timing_mul_b),
      .running     (timing_running),
      .busy        (timing_busy),
      .block_end   (timing_block_end),
      .block_done  (timing_block_done),
      .adjust_vld  (adjust_vld),
      .adjust      (adjust),
      .timing_last (timing_last),
      .timing_count(timing_count)
  );

  // fine pairs and their feed into the fit
  npl_trk_fine #(
      .ANG_W(ANG_W),
      .X_W  (X_W)
  ) u_fine (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (seq_clear),
      .restart        (state == ST_COARSE_SET),
      .fine_mode      (mode == MODE_FINE),
      .det_strong     (det_strong),
      .long_preamble  (long_preamble),
      .half_segment   (half_segment),
      .fine_d8        (fine_d8),
      .fine_pairs_log2(fine_pairs_log2),
      .zk_skip        (zk_skip),
      .symbol_samples (symbol_samples),
      .zk_vld         (zk_vld),
      .block_end      (timing_block_end),
      .adjust_vld     (adjust_vld),
      .push           (zk_push),
      .slip           (zk_paired && !zk_push),
      .angle          (atan_angle),
      .index          (zk_index),
      .part_take      (state == ST_FINE_PART),
      .feed_start     (state == ST_FINE_SET),
      .feed_step      (state == ST_FEED),
      .zk_age         (zk_age),
      .freq_step      (product[23:0]),
      .timing_length  (timing_length),
      .skip_set       (skip_set),
      .timing_open    (timing_open),
      .deadline       (fine_deadline),
      .taken          (fine_taken),
      .pairs_any      (pairs_any),
      .last_pair      (last_pair),
      .sum            (fine_sum),
      .mean           (fine_mean),
      .pair_recip     (pair_recip),
      .d_log2         (fine_d_log2),
      .feeding        (feeding),
      .feed_df        (fine_df),
      .feed_time      (feed_time),
      .feed_angle     (feed_angle),
      .feed_index     (feed_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_open  <= 1'b0;
      ring_index <= {X_W{1'b0}};
    end else if (seq_clear || state == ST_COARSE_SET || (zk_paired && !zk_push)
                 || (adjust_vld && mode == MODE_FINE)) begin
      ring_open <= 1'b0;
    end else if (zk_push) begin
      ring_open  <= 1'b1;
      ring_index <= zk_index;
    end
  end

  // fit of the committed symbols, its solution and the accumulation steps
  npl_trk_accum u_accum (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (seq_clear),
      .restart       (state == ST_FINE_SET),
      .accumulating  (mode == MODE_ACCUM),
      .add_go        (state == ST_FIT_ADD),
      .angle         (fit_angle),
      .index         (fit_x),
      .go            (solve_start),
      .final_fit     (final_apply),
      .stepped_count (stepped_count),
      .zk_take       (zk_take || angle_take),
      .zk_age        (angle_take ? angle_age : zk_age),
      .half_symbol   (symbol_samples[9:1]),
      .sfd_index     (sfd_index),
      .lead          (lead),
      .recip_mant    (recip_mant),
      .recip_shift   (recip_shift),
      .spread_log2   (spread_log2),
      .mul_p         (mul_p),
      .fit_mul_a     (fit_mul_a),
      .fit_mul_b     (fit_mul_b),
      .fit_owns      (fit_owns),
      .solve_mul_a   (solve_mul_a),
      .solve_mul_b   (solve_mul_b),
      .solve_owns    (solve_owns),
      .recip_fit     (solve_recip_fit),
      .fit_done      (fit_done),
      .fit_count     (fit_count),
      .step_due      (step_due),
      .done          (solve_done),
      .freq_step     (solve_freq_step),
      .phase_step    (solve_phase_step),
      .slope_report  (fit_slope)
  );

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
      skip_left      <= 4'd0;
      zk_index       <= {X_W{1'b0}};
      sfd_index      <= {X_W{1'b0}};
      coarse_angle   <= {(ANG_W + 6) {1'b0}};
      coarse_checked <= 1'b0;
      fit_angle      <= {ANG_W{1'b0}};
      fit_x          <= {X_W{1'b0}};
      freq_step      <= 24'd0;
      from_fit       <= 1'b0;
      report         <= 1'b0;
      final_apply    <= 1'b0;
      solve_start    <= 1'b0;
      stepped_count  <= 9'd0;
      det_pending    <= 1'b0;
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
      angle_ready    <= 1'b0;
      zk_in_block    <= 1'b0;
      zk_was_slip    <= 1'b0;
      trim_vld       <= 1'b0;
      trim_delta     <= 16'd0;
      fine_done      <= 1'b0;
    end else if (seq_clear) begin
      // a receive that lost its lock searches again from the start frequency
      state       <= ST_IDLE;
      mode        <= MODE_NONE;
      atan_start  <= 1'b0;
      angle_ready <= 1'b0;
      det_pending <= 1'b0;
      sfd_pending <= 1'b0;
      solve_start <= 1'b0;
      // the oscillator itself clears on a soft reset, and takes the start frequency in the next idle cycle
      freq_load   <= !srst && (freq_est != freq_init);
      freq_est    <= srst ? 24'd0 : freq_init;
      phase_add   <= 1'b0;
      lock_req    <= 1'b0;
      lock_pulse  <= 1'b0;
      ppm_vld     <= 1'b0;
      ppm_full    <= 1'b0;
      drift_rate  <= 42'd0;
      trim_vld    <= 1'b0;
      fine_done   <= 1'b0;
    end else begin
      atan_start  <= 1'b0;
      solve_start <= 1'b0;
      freq_load   <= 1'b0;
      phase_add   <= 1'b0;
      lock_req    <= 1'b0;
      lock_pulse  <= 1'b0;
      ppm_vld     <= 1'b0;
      trim_vld    <= 1'b0;

      // events wait while the sequencer is busy
      if (acq_det && searching && mode == MODE_NONE) begin
        det_pending <= 1'b1;
      end
      // the last SFD symbol is the newest z_k, whose index the counter may have passed already
      if (sfd_det && mode == MODE_ACCUM) begin
        sfd_pending <= 1'b1;
        sfd_index   <= zk_vld ? symbol_index : symbol_index - {{(X_W - 1) {1'b0}}, 1'b1};
      end

      case (state)
        ST_IDLE: begin
          if (det_pending && diff_only) begin
            det_pending <= 1'b0;
            atan_start  <= 1'b1;
            atan_re     <= det_diff_i;
            atan_im     <= det_diff_q;
            state       <= ST_DIFF;
          end else if (det_pending) begin
            det_pending <= 1'b0;
            atan_start  <= 1'b1;
            atan_re     <= {{(ATAN_IN_W - QSUM_W) {first_qsum_i[QSUM_W-1]}}, first_qsum_i};
            atan_im     <= {{(ATAN_IN_W - QSUM_W) {first_qsum_q[QSUM_W-1]}}, first_qsum_q};
            state       <= ST_QSUM;
          end else if (feeding) begin
            mul_a     <= {{(MUL_A_W - 24) {fine_df[23]}}, fine_df};
            mul_b     <= {4'd0, feed_time};
            mul_shift <= 6'd16;
            resume    <= ST_FEED;
            state     <= ST_WAIT;
          end else if (sfd_go) begin
            // the correction is made whatever LS_EN, which selects only the reported estimate
            sfd_pending <= 1'b0;
            mode        <= MODE_DONE;
            if (fit_count >= 9'd3) begin
              final_apply <= 1'b1;
              solve_start <= 1'b1;
              state       <= ST_SOLVE;
            end
          end else if (step_go) begin
            stepped_count <= fit_count;
            final_apply   <= 1'b0;
            solve_start   <= 1'b1;
            state         <= ST_SOLVE;
          end else if (angle_take) begin
            // The SFD decision comes after the last SFD symbol was committed, so that symbol leaves the fit.
            fit_angle <= angle_value;
            fit_x     <= angle_index;
            if (!(sfd_pending && angle_index == sfd_index)) begin
              state <= ST_FIT_ADD;
            end
          end else if (zk_pending) begin
            zk_index      <= zk_hold_index;
            zk_in_block   <= timing_open && zk_hold_split;
            zk_was_slip   <= zk_hold_slip;
            atan_start    <= 1'b1;
            atan_re       <= {{2{zk_hold_i[21]}}, zk_hold_i};
            atan_im       <= {{2{zk_hold_q[21]}}, zk_hold_q};
            state         <= ST_ZK;
          end else if (mode == MODE_FINE && fine_deadline && !timing_busy && pairs_any) begin
            // at the deadline the pairs taken so far give the fine estimate
            mul_a     <= {{(MUL_A_W - ANG_W - 4) {fine_sum[ANG_W+3]}}, fine_sum};
            mul_b     <= pair_recip;
            mul_shift <= 6'd16;
            resume    <= ST_FINE_PART;
            state     <= ST_WAIT;
          end else if (mode == MODE_FINE && fine_deadline && !timing_busy) begin
            // without a pair the lock keeps the coarse frequency
            mul_a     <= {MUL_A_W{1'b0}};
            mul_b     <= recip_b;
            mul_shift <= fine_shift;
            resume    <= ST_FINE_SET;
            state     <= ST_WAIT;
          end
        end

        // the lock waits for the correction of the last timing block
        ST_WAIT: begin
          if (!(resume == ST_FINE_SET && timing_busy)) begin
            state <= resume;
          end
        end

        ST_QSUM: begin
          if (atan_done) begin
            atan_start <= 1'b1;
            if (quarter == 2'd3) begin
              atan_re <= det_diff_i;
              atan_im <= det_diff_q;
              state   <= ST_DIFF;
            end else begin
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
          skip_left  <= skip_set;
          report     <= 1'b1;
          from_fit   <= 1'b0;
          state      <= ST_RATE;
        end

        ST_ZK: begin
          if (atan_done) begin
            angle_ready <= 1'b1;
          end
          if ((atan_done || angle_ready) && !timing_running) begin
            angle_ready <= 1'b0;
            state       <= ST_IDLE;
            if (skip_left != 4'd0) begin
              skip_left <= skip_left - 4'd1;
            end else if (mode == MODE_FINE) begin
              // the last pair of the lock phase gives the fine estimate
              if (zk_push && last_pair) begin
                mul_a     <= {{(MUL_A_W - ANG_W - 20) {fine_mean[ANG_W+3]}}, fine_mean, 16'd0};
                mul_b     <= recip_b;
                mul_shift <= fine_shift;
                resume    <= ST_FINE_SET;
                state     <= ST_WAIT;
              end
            end
          end
        end

        // fine-stage angles enter the fit oldest first, ahead of the committed symbols
        ST_FEED: begin
          fit_angle <= feed_angle + product[ANG_W-1:0];
          fit_x     <= feed_index;
          state     <= ST_FIT_ADD;
        end

        // the fit owns the multiplier until the sums are updated
        ST_FIT_ADD: begin
          if (fit_done) begin
            state <= ST_IDLE;
          end
        end

        ST_FINE_SET: begin
          freq_est    <= freq_est + product[23:0];
          freq_load   <= 1'b1;
          lock_pulse  <= 1'b1;
          fine_done   <= 1'b1;
          mode        <= MODE_ACCUM;
          from_fit      <= 1'b0;
          report        <= 1'b1;
          stepped_count <= 9'd0;
          state         <= ST_RATE;
        end

        // the solution owns the multiplier
        ST_SOLVE: begin
          if (solve_done) begin
            state <= ST_APPLY;
          end
        end

        // A step reports no estimate, and the one at SFD detection only with LS_EN.
        ST_APPLY: begin
          freq_est   <= freq_est + solve_freq_step;
          freq_load  <= 1'b1;
          phase_add  <= 1'b1;
          phase_step <= solve_phase_step;
          if (final_apply) begin
            from_fit <= ls_en;
            report   <= ls_en;
          end else begin
            report <= 1'b0;
          end
          state <= ST_RATE;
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
          if (!report) begin
            state <= ST_IDLE;
          end else begin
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
        end

        ST_FINE_PART: begin
          mul_a     <= {{(MUL_A_W - ANG_W - 20) {product[ANG_W+3]}}, product[ANG_W+3:0], 16'd0};
          mul_b     <= recip_b;
          mul_shift <= fine_shift;
          resume    <= ST_FINE_SET;
          state     <= ST_WAIT;
        end

        // the step is rounded to the nearest code
        ST_TRIM: begin
          trim_delta <= trim_round;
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
