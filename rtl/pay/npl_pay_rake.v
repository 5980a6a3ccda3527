module npl_pay_rake (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             data_mode,
    input  wire             sts_mode,
    input  wire             data_sym,
    input  wire             mf_vld,
    input  wire [ 8*18-1:0] mf_i,
    input  wire [ 8*18-1:0] mf_q,
    input  wire [      9:0] mf_tap,
    input  wire             rake_load,
    input  wire [      4:0] rake_n,
    input  wire [16*10-1:0] rake_tap,
    input  wire [ 16*8-1:0] rake_wi,
    input  wire [ 16*8-1:0] rake_wq,
    input  wire [      4:0] shift,
    input  wire [      6:0] offset,
    input  wire [      5:0] fraction,
    input  wire [      7:0] loop_kp,
    input  wire [      7:0] loop_ki,
    output wire             soft_vld,
    output wire [      3:0] soft_value,
    output wire             sts_taken
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_pay_regs.vh"

  localparam FINGERS = NPL_RAKE_N;
  localparam LAG_W = 7;
  localparam TAP_W = NPL_TAP_W;
  localparam SAMPLE_W = NPL_MF_W;
  localparam WEIGHT_W = NPL_RAKE_W;
  localparam PROD_W = SAMPLE_W + WEIGHT_W;
  localparam ACC_W = PROD_W + 5;
  localparam [3:0] CYCLE_LAST = 4'd15;
  localparam TURN_W = ACC_W + 1;
  localparam COEF_W = 9;
  localparam TURN_PROD_W = ACC_W + COEF_W;
  localparam PHASE_W = 24;
  localparam signed [TURN_W-1:0] SOFT_HI = NPL_PAY_SOFT_LIMIT;
  localparam signed [TURN_W-1:0] SOFT_LO = -NPL_PAY_SOFT_LIMIT;

  // fingers, held for the whole frame
  reg         [         4:0] count_q;
  reg         [   TAP_W-1:0] tap_q         [  0:FINGERS-1];
  reg         [WEIGHT_W-1:0] wi_q          [  0:FINGERS-1];
  reg         [WEIGHT_W-1:0] wq_q          [  0:FINGERS-1];

  // samples at the finger lags moved by the offset (a) and one chip later (b), one bank filling
  // while the other is summed
  reg         [SAMPLE_W-1:0] cap_ai_q      [0:2*FINGERS-1];
  reg         [SAMPLE_W-1:0] cap_aq_q      [0:2*FINGERS-1];
  reg         [SAMPLE_W-1:0] cap_bi_q      [0:2*FINGERS-1];
  reg         [SAMPLE_W-1:0] cap_bq_q      [0:2*FINGERS-1];
  reg                        bank_q;
  reg                        open_q;
  // STS symbols: fingers of this frame, a symbol that enters the filter, and the lags captured
  reg                        fingers_new_q;
  reg                        sts_ready_q;
  reg                        sts_open_q;
  reg         [2*FINGERS-1:0] valid_a_q;
  reg         [2*FINGERS-1:0] valid_b_q;
  reg         [         6:0] offset_q;
  reg         [         5:0] fraction_q;

  // sum pipeline
  reg                        mac_run_q;
  reg         [         3:0] mac_index_q;
  reg                        mac_bank_q;
  reg                        mac_sts_q;
  reg                        s1_sts_q;
  reg                        s2_sts_q;
  reg                        s3_term_sts_q;
  reg                        s3_sts_q;
  reg                        s4_sts_q;
  reg                        s5_sts_q;
  reg                        s6_sts_q;
  reg                        s1_vld_q;
  reg                        s1_first_q;
  reg                        s1_last_q;
  reg signed  [SAMPLE_W-1:0] s1_ai_q;
  reg signed  [SAMPLE_W-1:0] s1_aq_q;
  reg signed  [SAMPLE_W-1:0] s1_bi_q;
  reg signed  [SAMPLE_W-1:0] s1_bq_q;
  reg signed  [WEIGHT_W-1:0] s1_wi_q;
  reg signed  [WEIGHT_W-1:0] s1_wq_q;
  reg                        s2_vld_q;
  reg                        s2_first_q;
  reg                        s2_last_q;
  reg signed  [  PROD_W-1:0] s2_ai_q;
  reg signed  [  PROD_W-1:0] s2_aq_q;
  reg signed  [  PROD_W-1:0] s2_bi_q;
  reg signed  [  PROD_W-1:0] s2_bq_q;
  reg signed  [  PROD_W-1:0] s2_ai_wq_q;
  reg signed  [  PROD_W-1:0] s2_aq_wi_q;
  reg signed  [  PROD_W-1:0] s2_bi_wq_q;
  reg signed  [  PROD_W-1:0] s2_bq_wi_q;
  reg                        s3_term_vld_q;
  reg                        s3_first_q;
  reg                        s3_last_q;
  reg signed  [    PROD_W:0] s3_term_a_q;
  reg signed  [    PROD_W:0] s3_term_b_q;
  reg signed  [    PROD_W:0] s3_imag_term_a_q;
  reg signed  [    PROD_W:0] s3_imag_term_b_q;
  reg signed  [   ACC_W-1:0] acc_a_q;
  reg signed  [   ACC_W-1:0] acc_b_q;
  reg signed  [   ACC_W-1:0] acc_imag_a_q;
  reg signed  [   ACC_W-1:0] acc_imag_b_q;
  reg                        s3_vld_q;
  reg signed  [   ACC_W-1:0] s3_sum_a_q;
  reg signed  [   ACC_W-1:0] s3_sum_b_q;
  reg signed  [   ACC_W-1:0] s3_imag_sum_a_q;
  reg signed  [   ACC_W-1:0] s3_imag_sum_b_q;
  reg         [         5:0] mac_fraction_q;
  reg         [         5:0] s3_fraction_q;
  reg                        s4_vld_q;
  reg signed  [   ACC_W-1:0] s4_sum_a_q;
  reg signed  [     ACC_W:0] s4_step_q;
  reg signed  [   ACC_W-1:0] s4_imag_sum_a_q;
  reg signed  [     ACC_W:0] s4_imag_step_q;
  reg         [         5:0] s4_fraction_q;
  reg                        s5_vld_q;
  reg signed  [   ACC_W-1:0] s5_sum_a_q;
  reg signed  [  ACC_W+7:0] s5_part_q;
  reg signed  [   ACC_W-1:0] s5_imag_sum_a_q;
  reg signed  [  ACC_W+7:0] s5_imag_part_q;
  reg                        s6_vld_q;
  reg signed  [   ACC_W-1:0] s6_sum_q;
  reg signed  [   ACC_W-1:0] s6_imag_q;
  reg                        s7_vld_q;
  reg signed  [TURN_PROD_W-1:0] s7_real_cos_q;
  reg signed  [TURN_PROD_W-1:0] s7_imag_sin_q;
  reg signed  [TURN_PROD_W-1:0] s7_imag_cos_q;
  reg signed  [TURN_PROD_W-1:0] s7_real_sin_q;
  reg                        s8_vld_q;
  reg signed  [  TURN_W-1:0] s8_real_q;
  reg signed  [  TURN_W-1:0] s8_imag_q;
  reg                        soft_vld_q;
  reg         [         3:0] soft_q;

  // carrier phase loop, zero at the first data symbol of a frame
  reg                        loop_on_q;
  reg         [         7:0] kp_q;
  reg         [         7:0] ki_q;
  reg         [ PHASE_W-1:0] theta_q;
  reg signed  [ PHASE_W-1:0] omega_q;
  reg                        error_vld_q;
  reg signed  [         3:0] error_q;
  reg                        error_flip_q;
  reg signed  [  TURN_W-1:0] round_half_q;
  reg signed  [   COEF_W-1:0] cos_q;
  reg signed  [   COEF_W-1:0] sin_q;

  wire        [         3:0] cycle_index;
  wire                       aligned;
  wire                       sym_cycle;
  wire                       sym_end;
  wire                       open_now;
  wire                       sts_cycle;
  wire                       drop_a = mac_sts_q && !valid_a_q[{mac_bank_q, mac_index_q}];
  wire                       drop_b = mac_sts_q && !valid_b_q[{mac_bank_q, mac_index_q}];
  wire                       sts_wrap;
  wire                       sts_close;
  wire                       cap_bank;
  wire        [         6:0] offset_now;
  wire signed [   ACC_W-1:0] acc_a_next;
  wire signed [   ACC_W-1:0] acc_b_next;
  wire signed [   ACC_W-1:0] term_a_wide;
  wire signed [   ACC_W-1:0] term_b_wide;
  wire signed [   ACC_W-1:0] imag_a_next;
  wire signed [   ACC_W-1:0] imag_b_next;
  wire signed [   ACC_W-1:0] imag_a_wide;
  wire signed [   ACC_W-1:0] imag_b_wide;
  // the interpolated sums lie between the two sums, so they fit their width, and a turned
  // value is at most sqrt(2) times its sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  ACC_W+7:0] interpolated;
  wire signed [  ACC_W+7:0] interpolated_imag;
  wire signed [TURN_PROD_W:0] turned_real;
  wire signed [TURN_PROD_W:0] turned_imag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  TURN_W-1:0] scaled;
  wire signed [  TURN_W-1:0] scaled_imag;
  wire signed [         3:0] error;
  wire signed [         3:0] soft_next;
  wire signed [         3:0] detector;
  wire        [         7:0] table_cos;
  wire        [         7:0] table_sin;
  wire signed [        11:0] kp_term;
  wire signed [        11:0] ki_term;
  integer                    f;

  // capture lags, modulo one data symbol, and in the STS the whole tap moved by the signed offset
  reg         [   LAG_W-1:0] lag_a         [  0:FINGERS-1];
  reg         [   LAG_W-1:0] lag_b         [  0:FINGERS-1];
  reg         [   TAP_W-1:0] sts_a         [  0:FINGERS-1];
  reg         [   TAP_W-1:0] sts_b         [  0:FINGERS-1];
  reg         [ FINGERS-1:0] hit_a;
  reg         [ FINGERS-1:0] hit_b;
  reg         [   LAG_W-1:0] lane_a        [  0:FINGERS-1];
  reg         [   LAG_W-1:0] lane_b        [  0:FINGERS-1];
  wire        [   TAP_W-1:0] offset_wide = {{(TAP_W - 7) {offset_now[6]}}, offset_now};
  integer                    g;

  always @* begin
    for (g = 0; g < FINGERS; g = g + 1) begin
      lag_a[g] = tap_q[g][LAG_W-1:0] + offset_now;
      lag_b[g] = tap_q[g][LAG_W-1:0] + offset_now + 1'b1;
      sts_a[g] = tap_q[g] + offset_wide;
      sts_b[g] = tap_q[g] + offset_wide + 1'b1;
      hit_a[g] = sts_cycle ? (sts_a[g][TAP_W-1:3] == mf_tap[TAP_W-1:3]) : (sym_cycle && (lag_a[g][6:3] == cycle_index));
      hit_b[g] = sts_cycle ? (sts_b[g][TAP_W-1:3] == mf_tap[TAP_W-1:3]) : (sym_cycle && (lag_b[g][6:3] == cycle_index));
      lane_a[g] = sts_cycle ? {4'd0, sts_a[g][2:0]} : lag_a[g];
      lane_b[g] = sts_cycle ? {4'd0, sts_b[g][2:0]} : lag_b[g];
    end
  end

  // a symbol opens on lag 0 when the timeline marks it as data
  assign cycle_index = mf_tap[6:3];
  assign aligned = (mf_tap[2:0] == 3'd0) && (mf_tap[9:7] == 3'd0);
  assign sym_cycle = data_mode && mf_vld && aligned && ((cycle_index == 4'd0) ? data_sym : open_q);
  assign sym_end = sym_cycle && (cycle_index == CYCLE_LAST);
  assign open_now = sym_cycle && (cycle_index == 4'd0);
  assign sts_cycle = sts_mode && mf_vld;
  assign sts_wrap = sts_cycle && (mf_tap == {TAP_W{1'b0}});
  assign sts_close = sts_wrap && sts_open_q;
  assign cap_bank = sts_wrap ? !bank_q : bank_q;
  assign offset_now = (open_now || sts_wrap) ? offset : offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 5'd0;
      for (f = 0; f < FINGERS; f = f + 1) begin
        tap_q[f] <= {TAP_W{1'b0}};
        wi_q[f]  <= {WEIGHT_W{1'b0}};
        wq_q[f]  <= {WEIGHT_W{1'b0}};
      end
    end else if (rake_load) begin
      count_q <= (rake_n > FINGERS) ? FINGERS[4:0] : rake_n;
      for (f = 0; f < FINGERS; f = f + 1) begin
        tap_q[f] <= rake_tap[f*NPL_TAP_W+:TAP_W];
        wi_q[f]  <= rake_wi[f*WEIGHT_W+:WEIGHT_W];
        wq_q[f]  <= rake_wq[f*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  // fingers of the frame and the STS symbols that enter the filter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fingers_new_q <= 1'b0;
      sts_ready_q   <= 1'b0;
      sts_open_q    <= 1'b0;
    end else if (clear || !(sts_mode || data_mode)) begin
      fingers_new_q <= 1'b0;
      sts_ready_q   <= 1'b0;
      sts_open_q    <= 1'b0;
    end else begin
      if (rake_load) fingers_new_q <= 1'b1;
      if (sts_wrap) begin
        sts_ready_q <= fingers_new_q;
        sts_open_q  <= sts_ready_q;
      end
      if (!sts_mode) sts_open_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      open_q <= 1'b0;
      offset_q <= 7'd0;
      fraction_q <= 6'd0;
      valid_a_q <= {(2 * FINGERS) {1'b0}};
      valid_b_q <= {(2 * FINGERS) {1'b0}};
      for (f = 0; f < 2 * FINGERS; f = f + 1) begin
        cap_ai_q[f] <= {SAMPLE_W{1'b0}};
        cap_aq_q[f] <= {SAMPLE_W{1'b0}};
        cap_bi_q[f] <= {SAMPLE_W{1'b0}};
        cap_bq_q[f] <= {SAMPLE_W{1'b0}};
      end
    end else if (clear || !(data_mode || sts_mode)) begin
      // a frame can leave DATA inside a symbol, which must not open the next frame's first symbol
      bank_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      if (sts_mode) begin
        open_q <= 1'b0;
        if (sts_wrap) bank_q <= !bank_q;
      end else begin
        if (sym_cycle) open_q <= !sym_end;
        if (sym_end) bank_q <= !bank_q;
      end
      if (open_now || sts_wrap) begin
        offset_q   <= offset;
        fraction_q <= fraction;
      end
      for (f = 0; f < FINGERS; f = f + 1) begin
        if (hit_a[f]) begin
          cap_ai_q[{cap_bank, f[3:0]}] <= mf_i[lane_a[f][2:0]*SAMPLE_W+:SAMPLE_W];
          cap_aq_q[{cap_bank, f[3:0]}] <= mf_q[lane_a[f][2:0]*SAMPLE_W+:SAMPLE_W];
        end
        if (hit_b[f]) begin
          cap_bi_q[{cap_bank, f[3:0]}] <= mf_i[lane_b[f][2:0]*SAMPLE_W+:SAMPLE_W];
          cap_bq_q[{cap_bank, f[3:0]}] <= mf_q[lane_b[f][2:0]*SAMPLE_W+:SAMPLE_W];
        end
        // a lag that an STS symbol never reaches is left out of its sums
        if (sts_wrap) begin
          valid_a_q[{cap_bank, f[3:0]}] <= hit_a[f];
          valid_b_q[{cap_bank, f[3:0]}] <= hit_b[f];
        end else begin
          if (hit_a[f]) valid_a_q[{cap_bank, f[3:0]}] <= 1'b1;
          if (hit_b[f]) valid_b_q[{cap_bank, f[3:0]}] <= 1'b1;
        end
      end
    end
  end

  // one finger a cycle: select, multiply, accumulate w y
  assign term_a_wide = {{(ACC_W - PROD_W - 1) {s3_term_a_q[PROD_W]}}, s3_term_a_q};
  assign term_b_wide = {{(ACC_W - PROD_W - 1) {s3_term_b_q[PROD_W]}}, s3_term_b_q};
  assign imag_a_wide = {{(ACC_W - PROD_W - 1) {s3_imag_term_a_q[PROD_W]}}, s3_imag_term_a_q};
  assign imag_b_wide = {{(ACC_W - PROD_W - 1) {s3_imag_term_b_q[PROD_W]}}, s3_imag_term_b_q};
  assign acc_a_next = (s3_first_q ? {ACC_W{1'b0}} : acc_a_q) + term_a_wide;
  assign acc_b_next = (s3_first_q ? {ACC_W{1'b0}} : acc_b_q) + term_b_wide;
  assign imag_a_next = (s3_first_q ? {ACC_W{1'b0}} : acc_imag_a_q) + imag_a_wide;
  assign imag_b_next = (s3_first_q ? {ACC_W{1'b0}} : acc_imag_b_q) + imag_b_wide;
  assign interpolated = {{8{s5_sum_a_q[ACC_W-1]}}, s5_sum_a_q} + (s5_part_q >>> 6);
  assign interpolated_imag = {{8{s5_imag_sum_a_q[ACC_W-1]}}, s5_imag_sum_a_q} +
      (s5_imag_part_q >>> 6);

  // turn by -theta, with the factors 128 and 0 when the loop is off so that the plain sums
  // pass exactly
  assign turned_real = {s7_real_cos_q[TURN_PROD_W-1], s7_real_cos_q} +
      {s7_imag_sin_q[TURN_PROD_W-1], s7_imag_sin_q};
  assign turned_imag = {s7_imag_cos_q[TURN_PROD_W-1], s7_imag_cos_q} -
      {s7_real_sin_q[TURN_PROD_W-1], s7_real_sin_q};

  // half a soft step before the shift rounds instead of flooring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_half_q <= {TURN_W{1'b0}};
    else round_half_q <= ({{(TURN_W - 1) {1'b0}}, 1'b1} << shift) >>> 1;
  end

  assign scaled = (s8_real_q + round_half_q) >>> shift;
  assign scaled_imag = (s8_imag_q + round_half_q) >>> shift;
  assign soft_next = (scaled > SOFT_HI) ? SOFT_HI[3:0] :
      (scaled < SOFT_LO) ? SOFT_LO[3:0] : scaled[3:0];
  assign detector = (scaled_imag > SOFT_HI) ? SOFT_HI[3:0] :
      (scaled_imag < SOFT_LO) ? SOFT_LO[3:0] : scaled_imag[3:0];

  npl_fe_sincos u_sincos (
      .phase  (theta_q[PHASE_W-1-:8]),
      .cos_out(table_cos),
      .sin_out(table_sin)
  );

  // start phase of the data from the STS symbols
  wire [PHASE_W-1:0] sts_start;

  npl_pay_sts u_sts (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear || !(sts_mode || data_mode)),
      .sts_mode(sts_mode),
      .sum_vld (s6_vld_q && s6_sts_q),
      .sum_re  (s6_sum_q[ACC_W-1-:24]),
      .sum_im  (s6_imag_q[ACC_W-1-:24]),
      .taken   (sts_taken),
      .start   (sts_start)
  );

  // loop update, one a symbol, and the table values for the next symbol
  assign error = error_flip_q ? -error_q : error_q;
  assign kp_term = $signed({4'd0, kp_q}) * error;
  assign ki_term = $signed({4'd0, ki_q}) * error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_on_q <= 1'b0;
      kp_q <= 8'd0;
      ki_q <= 8'd0;
      theta_q <= {PHASE_W{1'b0}};
      omega_q <= {PHASE_W{1'b0}};
      cos_q <= {COEF_W{1'b0}};
      sin_q <= {COEF_W{1'b0}};
    end else if (clear || !data_mode) begin
      loop_on_q <= (loop_kp != 8'd0);
      kp_q <= loop_kp;
      ki_q <= loop_ki;
      theta_q <= (sts_taken && !clear && (loop_kp != 8'd0)) ? sts_start : {PHASE_W{1'b0}};
      omega_q <= {PHASE_W{1'b0}};
      cos_q <= 9'sd128;
      sin_q <= {COEF_W{1'b0}};
    end else begin
      if (error_vld_q) begin
        theta_q <= theta_q + omega_q + {{(PHASE_W - 20) {kp_term[11]}}, kp_term, 8'd0};
        omega_q <= omega_q + {{(PHASE_W - 14) {ki_term[11]}}, ki_term, 2'd0};
      end
      cos_q <= loop_on_q ? {table_cos[7], table_cos} : 9'sd128;
      sin_q <= loop_on_q ? {table_sin[7], table_sin} : {COEF_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_run_q <= 1'b0;
      mac_index_q <= 4'd0;
      mac_bank_q <= 1'b0;
      mac_fraction_q <= 6'd0;
      mac_sts_q <= 1'b0;
      s1_sts_q <= 1'b0;
      s2_sts_q <= 1'b0;
      s3_term_sts_q <= 1'b0;
      s3_sts_q <= 1'b0;
      s4_sts_q <= 1'b0;
      s5_sts_q <= 1'b0;
      s6_sts_q <= 1'b0;
      s1_vld_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_ai_q <= {SAMPLE_W{1'b0}};
      s1_aq_q <= {SAMPLE_W{1'b0}};
      s1_bi_q <= {SAMPLE_W{1'b0}};
      s1_bq_q <= {SAMPLE_W{1'b0}};
      s1_wi_q <= {WEIGHT_W{1'b0}};
      s1_wq_q <= {WEIGHT_W{1'b0}};
      s2_vld_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q <= 1'b0;
      s2_ai_q <= {PROD_W{1'b0}};
      s2_aq_q <= {PROD_W{1'b0}};
      s2_bi_q <= {PROD_W{1'b0}};
      s2_bq_q <= {PROD_W{1'b0}};
      s2_ai_wq_q <= {PROD_W{1'b0}};
      s2_aq_wi_q <= {PROD_W{1'b0}};
      s2_bi_wq_q <= {PROD_W{1'b0}};
      s2_bq_wi_q <= {PROD_W{1'b0}};
      s3_term_vld_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_last_q <= 1'b0;
      s3_term_a_q <= {(PROD_W + 1) {1'b0}};
      s3_term_b_q <= {(PROD_W + 1) {1'b0}};
      s3_imag_term_a_q <= {(PROD_W + 1) {1'b0}};
      s3_imag_term_b_q <= {(PROD_W + 1) {1'b0}};
      acc_a_q <= {ACC_W{1'b0}};
      acc_b_q <= {ACC_W{1'b0}};
      acc_imag_a_q <= {ACC_W{1'b0}};
      acc_imag_b_q <= {ACC_W{1'b0}};
      s3_vld_q <= 1'b0;
      s3_sum_a_q <= {ACC_W{1'b0}};
      s3_sum_b_q <= {ACC_W{1'b0}};
      s3_imag_sum_a_q <= {ACC_W{1'b0}};
      s3_imag_sum_b_q <= {ACC_W{1'b0}};
      s3_fraction_q <= 6'd0;
      s4_vld_q <= 1'b0;
      s4_sum_a_q <= {ACC_W{1'b0}};
      s4_step_q <= {(ACC_W + 1) {1'b0}};
      s4_imag_sum_a_q <= {ACC_W{1'b0}};
      s4_imag_step_q <= {(ACC_W + 1) {1'b0}};
      s4_fraction_q <= 6'd0;
      s5_vld_q <= 1'b0;
      s5_sum_a_q <= {ACC_W{1'b0}};
      s5_part_q <= {(ACC_W + 8) {1'b0}};
      s5_imag_sum_a_q <= {ACC_W{1'b0}};
      s5_imag_part_q <= {(ACC_W + 8) {1'b0}};
      s6_vld_q <= 1'b0;
      s6_sum_q <= {ACC_W{1'b0}};
      s6_imag_q <= {ACC_W{1'b0}};
      s7_vld_q <= 1'b0;
      s7_real_cos_q <= {TURN_PROD_W{1'b0}};
      s7_imag_sin_q <= {TURN_PROD_W{1'b0}};
      s7_imag_cos_q <= {TURN_PROD_W{1'b0}};
      s7_real_sin_q <= {TURN_PROD_W{1'b0}};
      s8_vld_q <= 1'b0;
      s8_real_q <= {TURN_W{1'b0}};
      s8_imag_q <= {TURN_W{1'b0}};
      soft_vld_q <= 1'b0;
      soft_q <= 4'd0;
      error_vld_q <= 1'b0;
      error_q <= 4'sd0;
      error_flip_q <= 1'b0;
    end else if (clear) begin
      mac_run_q <= 1'b0;
      s1_vld_q <= 1'b0;
      s2_vld_q <= 1'b0;
      s3_term_vld_q <= 1'b0;
      s3_vld_q <= 1'b0;
      s4_vld_q <= 1'b0;
      s5_vld_q <= 1'b0;
      s6_vld_q <= 1'b0;
      s7_vld_q <= 1'b0;
      s8_vld_q <= 1'b0;
      soft_vld_q <= 1'b0;
      error_vld_q <= 1'b0;
    end else begin
      if (sym_end || sts_close) begin
        mac_run_q      <= 1'b1;
        mac_index_q    <= 4'd0;
        mac_bank_q     <= bank_q;
        mac_fraction_q <= fraction_q;
        mac_sts_q      <= sts_close;
      end else if (mac_run_q) begin
        mac_index_q <= mac_index_q + 1'b1;
        if (mac_index_q == CYCLE_LAST) mac_run_q <= 1'b0;
      end

      s1_vld_q <= mac_run_q;
      s1_first_q <= (mac_index_q == 4'd0);
      s1_last_q <= (mac_index_q == CYCLE_LAST);
      s1_sts_q <= mac_sts_q;
      s1_ai_q <= drop_a ? {SAMPLE_W{1'b0}} : cap_ai_q[{mac_bank_q, mac_index_q}];
      s1_aq_q <= drop_a ? {SAMPLE_W{1'b0}} : cap_aq_q[{mac_bank_q, mac_index_q}];
      s1_bi_q <= drop_b ? {SAMPLE_W{1'b0}} : cap_bi_q[{mac_bank_q, mac_index_q}];
      s1_bq_q <= drop_b ? {SAMPLE_W{1'b0}} : cap_bq_q[{mac_bank_q, mac_index_q}];
      s1_wi_q <= ({1'b0, mac_index_q} < count_q) ? wi_q[mac_index_q] : {WEIGHT_W{1'b0}};
      s1_wq_q <= ({1'b0, mac_index_q} < count_q) ? wq_q[mac_index_q] : {WEIGHT_W{1'b0}};

      s2_vld_q <= s1_vld_q;
      s2_sts_q <= s1_sts_q;
      s2_first_q <= s1_first_q;
      s2_last_q <= s1_last_q;
      s2_ai_q <= s1_ai_q * s1_wi_q;
      s2_aq_q <= s1_aq_q * s1_wq_q;
      s2_bi_q <= s1_bi_q * s1_wi_q;
      s2_bq_q <= s1_bq_q * s1_wq_q;
      s2_ai_wq_q <= s1_ai_q * s1_wq_q;
      s2_aq_wi_q <= s1_aq_q * s1_wi_q;
      s2_bi_wq_q <= s1_bi_q * s1_wq_q;
      s2_bq_wi_q <= s1_bq_q * s1_wi_q;

      s3_term_vld_q <= s2_vld_q;
      s3_term_sts_q <= s2_sts_q;
      s3_first_q <= s2_first_q;
      s3_last_q <= s2_last_q;
      s3_term_a_q <= {s2_ai_q[PROD_W-1], s2_ai_q} - {s2_aq_q[PROD_W-1], s2_aq_q};
      s3_term_b_q <= {s2_bi_q[PROD_W-1], s2_bi_q} - {s2_bq_q[PROD_W-1], s2_bq_q};
      s3_imag_term_a_q <= {s2_ai_wq_q[PROD_W-1], s2_ai_wq_q} + {s2_aq_wi_q[PROD_W-1], s2_aq_wi_q};
      s3_imag_term_b_q <= {s2_bi_wq_q[PROD_W-1], s2_bi_wq_q} + {s2_bq_wi_q[PROD_W-1], s2_bq_wi_q};

      if (s3_term_vld_q) begin
        acc_a_q <= acc_a_next;
        acc_b_q <= acc_b_next;
        acc_imag_a_q <= imag_a_next;
        acc_imag_b_q <= imag_b_next;
      end
      s3_vld_q <= s3_term_vld_q && s3_last_q;
      if (s3_term_vld_q && s3_last_q) begin
        s3_sum_a_q <= acc_a_next;
        s3_sum_b_q <= acc_b_next;
        s3_imag_sum_a_q <= imag_a_next;
        s3_imag_sum_b_q <= imag_b_next;
        s3_fraction_q <= mac_fraction_q;
        s3_sts_q <= s3_term_sts_q;
      end

      // linear interpolation between the two sums
      s4_vld_q <= s3_vld_q;
      if (s3_vld_q) begin
        s4_sum_a_q <= s3_sum_a_q;
        s4_step_q <= {s3_sum_b_q[ACC_W-1], s3_sum_b_q} - {s3_sum_a_q[ACC_W-1], s3_sum_a_q};
        s4_imag_sum_a_q <= s3_imag_sum_a_q;
        s4_imag_step_q <= {s3_imag_sum_b_q[ACC_W-1], s3_imag_sum_b_q} -
            {s3_imag_sum_a_q[ACC_W-1], s3_imag_sum_a_q};
        s4_fraction_q <= s3_fraction_q;
        s4_sts_q <= s3_sts_q;
      end

      s5_vld_q <= s4_vld_q;
      if (s4_vld_q) begin
        s5_sum_a_q <= s4_sum_a_q;
        s5_part_q <= s4_step_q * $signed({1'b0, s4_fraction_q});
        s5_imag_sum_a_q <= s4_imag_sum_a_q;
        s5_imag_part_q <= s4_imag_step_q * $signed({1'b0, s4_fraction_q});
        s5_sts_q <= s4_sts_q;
      end

      s6_vld_q <= s5_vld_q;
      if (s5_vld_q) begin
        s6_sum_q  <= interpolated[ACC_W-1:0];
        s6_imag_q <= interpolated_imag[ACC_W-1:0];
        s6_sts_q  <= s5_sts_q;
      end

      // an STS sum leaves for the filter and never becomes a soft bit
      s7_vld_q <= s6_vld_q && !s6_sts_q;
      if (s6_vld_q) begin
        s7_real_cos_q <= s6_sum_q * cos_q;
        s7_imag_sin_q <= s6_imag_q * sin_q;
        s7_imag_cos_q <= s6_imag_q * cos_q;
        s7_real_sin_q <= s6_sum_q * sin_q;
      end

      s8_vld_q <= s7_vld_q;
      if (s7_vld_q) begin
        s8_real_q <= turned_real[7+:TURN_W];
        s8_imag_q <= turned_imag[7+:TURN_W];
      end

      soft_vld_q  <= s8_vld_q;
      error_vld_q <= s8_vld_q && loop_on_q && data_mode;
      if (s8_vld_q) begin
        soft_q  <= soft_next;
        error_q <= detector;
        error_flip_q <= s8_real_q[TURN_W-1];
      end
    end
  end

  assign soft_vld   = soft_vld_q;
  assign soft_value = soft_q;

endmodule
