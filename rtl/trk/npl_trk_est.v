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
    input  wire        sfd_det,
    output reg         freq_load,
    output reg  [23:0] freq_est,
    output reg         phase_add,
    output reg  [31:0] phase_step,
    output reg         lock_req,
    output reg         lock_pulse,
    output reg         ppm_vld,
    output reg  [15:0] ppm,
    output reg  [41:0] drift_rate,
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
  // 88 ppm as oscillator frequency times RATIO, the ppm scale being 15625 / 2^42
  localparam signed [PROD_W-1:0] DRIFT_LIMIT = 68'sd24769797951;
  localparam signed [ANG_W+5:0] SEGMENT_TURN = 22'sd65536;

  localparam [1:0] MODE_NONE = 2'd0;
  localparam [1:0] MODE_FINE = 2'd1;
  localparam [1:0] MODE_ACCUM = 2'd2;
  localparam [1:0] MODE_DONE = 2'd3;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_QSUM = 5'd1;
  localparam [4:0] ST_DIFF = 5'd2;
  localparam [4:0] ST_COARSE_SET = 5'd4;
  localparam [4:0] ST_ZK = 5'd5;
  localparam [4:0] ST_ZK_SUM = 5'd6;
  localparam [4:0] ST_WAIT = 5'd7;
  localparam [4:0] ST_FINE_SET = 5'd8;
  localparam [4:0] ST_LS_DEN = 5'd9;
  localparam [4:0] ST_LS_SXY = 5'd10;
  localparam [4:0] ST_LS_NUM = 5'd12;
  localparam [4:0] ST_LS_FREQ = 5'd13;
  localparam [4:0] ST_LS_DIV = 5'd14;
  localparam [4:0] ST_LS_PHASE = 5'd15;
  localparam [4:0] ST_LS_SLOPE = 5'd16;
  localparam [4:0] ST_COARSE_RANGE = 5'd3;
  localparam [4:0] ST_ZK_SQ = 5'd21;
  localparam [4:0] ST_LS_SXX = 5'd22;
  localparam [4:0] ST_LS_CENTRE = 5'd23;
  localparam [4:0] ST_LS_OFFSET = 5'd24;
  localparam [4:0] ST_COARSE_CHECK = 5'd25;
  localparam [4:0] ST_FEED = 5'd26;
  localparam [4:0] ST_FIT_ADD = 5'd27;
  localparam [4:0] ST_RATE = 5'd17;
  localparam [4:0] ST_PPM = 5'd18;
  localparam [4:0] ST_PPM_SET = 5'd19;
  localparam [4:0] ST_TRIM = 5'd20;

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
  wire [3:0] fine_d = fine_d8 ? 4'd8 : 4'd4;
  reg det_strong;
  wire [3:0] fine_m = det_strong ? 4'd1 : 4'd1 << fine_pairs_log2;
  wire signed [ANG_W-1:0] fine_step = $signed(atan_angle - ring[fine_d-1]);
  wire signed [ANG_W+3:0] fine_sum_next = fine_sum + {{4{fine_step[ANG_W-1]}}, fine_step};
  wire signed [ANG_W+3:0] fine_mean = fine_sum_next >>> fine_pairs_log2;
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

  // pending events
  reg det_pending;
  reg zk_pending;
  reg [21:0] zk_hold_i;
  reg [21:0] zk_hold_q;
  reg zk_hold_commit;
  reg sfd_pending;

  reg [4:0] state;
  reg [4:0] resume;
  reg [5:0] mul_shift;

  wire [5:0] coarse_shift = {1'b0, recip_shift} + {3'd0, spread_log2} - {5'd0, half_segment};
  wire [5:0] fine_shift = {1'b0, recip_shift} + {3'd0, spread_log2} + (fine_d8 ? 6'd3 : 6'd2);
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

  // a coarse branch beyond 88 ppm is taken one segment turn nearer zero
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
      sfd_pending    <= 1'b0;
      freq_load      <= 1'b0;
      freq_est       <= 24'd0;
      phase_add      <= 1'b0;
      phase_step     <= 32'd0;
      lock_req       <= 1'b0;
      lock_pulse     <= 1'b0;
      ppm_vld        <= 1'b0;
      ppm            <= 16'd0;
      drift_rate     <= 42'd0;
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
      drift_rate  <= 42'd0;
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
      if (zk_vld && (mode == MODE_FINE || mode == MODE_ACCUM) && settle_left == 8'd0) begin
        if (zk_pending) begin
          zk_missed <= 1'b1;
        end
        zk_pending     <= 1'b1;
        zk_hold_i      <= zk_i;
        zk_hold_q      <= zk_q;
        zk_hold_commit <= zk_commit;
        zk_hold_index  <= symbol_index;
      end
      if (sfd_det && mode == MODE_ACCUM) begin
        sfd_pending <= 1'b1;
        sfd_index   <= symbol_index;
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
              end else begin
                fine_sum <= fine_sum_next;
                pairs    <= pairs + 4'd1;
                if (pairs + 4'd1 == fine_m) begin
                  mul_a     <= {{(MUL_A_W - ANG_W - 20) {fine_mean[ANG_W+3]}}, fine_mean, 16'd0};
                  mul_b     <= recip_b;
                  mul_shift <= fine_shift;
                  resume    <= ST_FINE_SET;
                  state     <= ST_WAIT;
                end
              end
            end else if (mode == MODE_ACCUM) begin
              if (zk_was_commit) begin
                fit_angle <= atan_angle;
                fit_x     <= zk_index;
                state     <= ST_FIT_ADD;
              end
            end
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

        ST_PPM_SET: begin
          ppm     <= ppm_over ? {product[PROD_W-1], {15{~product[PROD_W-1]}}} : product[15:0];
          ppm_vld <= 1'b1;
          if (from_fit) begin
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
