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
  localparam [15:0] PPM_SCALE = 16'd15625;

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
  localparam [4:0] ST_LS_T = 5'd9;
  localparam [4:0] ST_LS_N = 5'd10;
  localparam [4:0] ST_LS_NM = 5'd11;
  localparam [4:0] ST_LS_NP = 5'd12;
  localparam [4:0] ST_LS_FREQ = 5'd13;
  localparam [4:0] ST_LS_PHASE = 5'd15;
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
  wire [3:0] fine_m = 4'd1 << fine_pairs_log2;
  wire signed [ANG_W-1:0] fine_step = $signed(atan_angle - ring[fine_d-1]);
  wire signed [ANG_W+3:0] fine_sum_next = fine_sum + {{4{fine_step[ANG_W-1]}}, fine_step};
  wire signed [ANG_W+3:0] fine_mean = fine_sum_next >>> fine_pairs_log2;
  reg [ANG_W-1:0] last_angle;
  reg signed [Y_W-1:0] phase_y;
  wire signed [ANG_W-1:0] unwrap_step = $signed(atan_angle - last_angle);
  wire signed [Y_W-1:0] phase_next = (fit_count == 9'd0) ? {{(Y_W - ANG_W) {atan_angle[ANG_W-1]}}, atan_angle}
                                                          : phase_y + {{(Y_W - ANG_W) {unwrap_step[ANG_W-1]}}, unwrap_step};
  reg signed [SY_W-1:0] sum_y;
  reg signed [SXY_W-1:0] sum_xy;
  reg [8:0] symbol_next;
  reg zk_was_commit;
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
  wire signed [SXY_W+1:0] centred = {sum_xy[SXY_W-1], sum_xy, 1'b0} - mul_p[SXY_W+1:0];
  wire signed [MUL_A_W-1:0] centred_wide = {{(MUL_A_W - SXY_W - 2) {centred[SXY_W+1]}}, centred};
  wire signed [     10:0] extrap_index = {1'b0, symbol_next, 1'b0} + {6'd0, lead, 1'b0} - {2'b00, fit_count} + 11'sd1;
  wire ppm_over = (product > 68'sd32767) || (product < -68'sd32768);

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

  always @(*) begin
    case (state)
      ST_LS_T: recip_count = fit_count;
      ST_LS_N: recip_count = fit_count - 9'd1;
      ST_LS_NM: recip_count = fit_count + 9'd1;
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
      symbol_next    <= 9'd0;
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
    end else if (srst || idle) begin
      state       <= ST_IDLE;
      mode        <= MODE_NONE;
      atan_start  <= 1'b0;
      det_pending <= 1'b0;
      zk_pending  <= 1'b0;
      sfd_pending <= 1'b0;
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
        det_diff_i  <= acq_det_diff_i;
        det_diff_q  <= acq_det_diff_q;
        det_qsum_i  <= acq_det_qsum_i;
        det_qsum_q  <= acq_det_qsum_q;
      end
      if (zk_vld && (mode == MODE_FINE || mode == MODE_ACCUM) && settle_left == 8'd0) begin
        if (zk_pending) begin
          zk_missed <= 1'b1;
        end
        zk_pending     <= 1'b1;
        zk_hold_i      <= zk_i;
        zk_hold_q      <= zk_q;
        zk_hold_commit <= zk_commit;
      end
      if (sfd_det && mode == MODE_ACCUM) begin
        sfd_pending <= 1'b1;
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
          end else if (sfd_pending) begin
            sfd_pending <= 1'b0;
            mode        <= MODE_DONE;
            if (ls_en && fit_count >= 9'd3) begin
              mul_a     <= {{(MUL_A_W - SY_W) {sum_y[SY_W-1]}}, sum_y};
              mul_b     <= $signed({9'd0, fit_count}) - 18'sd1;
              mul_shift <= 6'd0;
              resume    <= ST_LS_T;
              state     <= ST_WAIT;
            end
          end else if (zk_pending) begin
            zk_pending    <= 1'b0;
            zk_was_commit <= zk_hold_commit;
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
            mul_a <= {{(MUL_A_W - ANG_W - 22) {segment_angle[ANG_W+5]}}, segment_angle, 16'd0};
            mul_b <= recip_b;
            mul_shift <= coarse_shift;
            resume <= ST_COARSE_SET;
            state <= ST_WAIT;
          end
        end

        ST_COARSE_SET: begin
          freq_est   <= product[23:0];
          freq_load  <= 1'b1;
          lock_req   <= 1'b1;
          mode       <= MODE_FINE;
          skip_left  <= zk_skip;
          ring_count <= 4'd0;
          pairs      <= 4'd0;
          fine_sum   <= {(ANG_W + 4) {1'b0}};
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
                last_angle <= atan_angle;
                phase_y    <= phase_next;
                sum_y      <= sum_y + {{(SY_W - Y_W) {phase_next[Y_W-1]}}, phase_next};
                mul_a      <= {{(MUL_A_W - Y_W) {phase_next[Y_W-1]}}, phase_next};
                mul_b      <= {9'd0, fit_count};
                mul_shift  <= 6'd0;
                resume     <= ST_ZK_SUM;
                state      <= ST_WAIT;
              end
              if (zk_was_commit || fit_count != 9'd0) begin
                symbol_next <= symbol_next + 9'd1;
              end
            end
          end
        end

        ST_ZK_SUM: begin
          sum_xy    <= sum_xy + mul_p[SXY_W-1:0];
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
          fit_count   <= 9'd0;
          symbol_next <= 9'd0;
          sum_y       <= {SY_W{1'b0}};
          sum_xy      <= {SXY_W{1'b0}};
          from_fit    <= 1'b0;
          state       <= ST_RATE;
        end

        // slope = 6 (2 Sxy - (N-1) Sy) / (N (N-1) (N+1)), turns per symbol times 2^20
        ST_LS_T: begin
          mul_a     <= (centred_wide <<< 6) + (centred_wide <<< 5);
          mul_b     <= recip_b;
          mul_shift <= {1'b0, recip_shift};
          resume    <= ST_LS_N;
          state     <= ST_WAIT;
        end

        ST_LS_N: begin
          mul_a     <= product[MUL_A_W-1:0];
          mul_b     <= recip_b;
          mul_shift <= {1'b0, recip_shift};
          resume    <= ST_LS_NM;
          state     <= ST_WAIT;
        end

        ST_LS_NM: begin
          mul_a     <= product[MUL_A_W-1:0];
          mul_b     <= recip_b;
          mul_shift <= {1'b0, recip_shift};
          resume    <= ST_LS_NP;
          state     <= ST_WAIT;
        end

        ST_LS_NP: begin
          slope     <= product[MUL_A_W-1:0];
          fit_slope <= product[31:0];
          mul_a     <= product[MUL_A_W-1:0] <<< 12;
          mul_b     <= recip_b;
          mul_shift <= freq_shift;
          resume    <= ST_LS_FREQ;
          state     <= ST_WAIT;
        end

        // The phase step is the drift from the centre of the fit only, so the STS and data
        // keep the phase of the preamble CIR that the rake weights come from.
        ST_LS_FREQ: begin
          freq_step <= product[23:0];
          mul_a     <= slope;
          mul_b     <= {{(MUL_B_W - 11) {extrap_index[10]}}, extrap_index};
          mul_shift <= 6'd1;
          resume    <= ST_LS_PHASE;
          state     <= ST_WAIT;
        end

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
