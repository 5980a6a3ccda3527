module npl_pay_rake (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             data_mode,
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
    output wire             soft_vld,
    output wire [      3:0] soft_value
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_pay_regs.vh"

  localparam FINGERS = NPL_RAKE_N;
  localparam LAG_W = 7;
  localparam SAMPLE_W = NPL_MF_W;
  localparam WEIGHT_W = NPL_RAKE_W;
  localparam PROD_W = SAMPLE_W + WEIGHT_W;
  localparam ACC_W = PROD_W + 5;
  localparam [3:0] CYCLE_LAST = 4'd15;
  localparam signed [ACC_W-1:0] SOFT_HI = NPL_PAY_SOFT_LIMIT;
  localparam signed [ACC_W-1:0] SOFT_LO = -NPL_PAY_SOFT_LIMIT;

  // fingers, held for the whole frame
  reg         [         4:0] count_q;
  reg         [   LAG_W-1:0] lag_q         [  0:FINGERS-1];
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
  reg         [         6:0] offset_q;
  reg         [         5:0] fraction_q;

  // sum pipeline
  reg                        mac_run_q;
  reg         [         3:0] mac_index_q;
  reg                        mac_bank_q;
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
  reg                        s3_term_vld_q;
  reg                        s3_first_q;
  reg                        s3_last_q;
  reg signed  [    PROD_W:0] s3_term_a_q;
  reg signed  [    PROD_W:0] s3_term_b_q;
  reg signed  [   ACC_W-1:0] acc_a_q;
  reg signed  [   ACC_W-1:0] acc_b_q;
  reg                        s3_vld_q;
  reg signed  [   ACC_W-1:0] s3_sum_a_q;
  reg signed  [   ACC_W-1:0] s3_sum_b_q;
  reg         [         5:0] mac_fraction_q;
  reg         [         5:0] s3_fraction_q;
  reg                        s4_vld_q;
  reg signed  [   ACC_W-1:0] s4_sum_a_q;
  reg signed  [     ACC_W:0] s4_step_q;
  reg         [         5:0] s4_fraction_q;
  reg                        s5_vld_q;
  reg signed  [   ACC_W-1:0] s5_sum_a_q;
  reg signed  [  ACC_W+7:0] s5_part_q;
  reg                        s6_vld_q;
  reg signed  [   ACC_W-1:0] s6_sum_q;
  reg                        soft_vld_q;
  reg         [         3:0] soft_q;

  wire        [         3:0] cycle_index;
  wire                       aligned;
  wire                       sym_cycle;
  wire                       sym_end;
  wire                       open_now;
  wire        [         6:0] offset_now;
  wire signed [   ACC_W-1:0] acc_a_next;
  wire signed [   ACC_W-1:0] acc_b_next;
  wire signed [   ACC_W-1:0] term_a_wide;
  wire signed [   ACC_W-1:0] term_b_wide;
  // the interpolated sum lies between the two sums, so it fits their width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  ACC_W+7:0] interpolated;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [   ACC_W-1:0] scaled;
  wire signed [   ACC_W-1:0] round_half;
  integer                    f;

  // capture lags, modulo one data symbol
  reg         [   LAG_W-1:0] lag_a         [  0:FINGERS-1];
  reg         [   LAG_W-1:0] lag_b         [  0:FINGERS-1];
  integer                    g;

  always @* begin
    for (g = 0; g < FINGERS; g = g + 1) begin
      lag_a[g] = lag_q[g] + offset_now;
      lag_b[g] = lag_q[g] + offset_now + 1'b1;
    end
  end

  // a symbol opens on lag 0 when the timeline marks it as data
  assign cycle_index = mf_tap[6:3];
  assign aligned = (mf_tap[2:0] == 3'd0) && (mf_tap[9:7] == 3'd0);
  assign sym_cycle = data_mode && mf_vld && aligned && ((cycle_index == 4'd0) ? data_sym : open_q);
  assign sym_end = sym_cycle && (cycle_index == CYCLE_LAST);
  assign open_now = sym_cycle && (cycle_index == 4'd0);
  assign offset_now = open_now ? offset : offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 5'd0;
      for (f = 0; f < FINGERS; f = f + 1) begin
        lag_q[f] <= {LAG_W{1'b0}};
        wi_q[f]  <= {WEIGHT_W{1'b0}};
        wq_q[f]  <= {WEIGHT_W{1'b0}};
      end
    end else if (rake_load) begin
      count_q <= (rake_n > FINGERS) ? FINGERS[4:0] : rake_n;
      for (f = 0; f < FINGERS; f = f + 1) begin
        lag_q[f] <= rake_tap[f*NPL_TAP_W+:LAG_W];
        wi_q[f]  <= rake_wi[f*WEIGHT_W+:WEIGHT_W];
        wq_q[f]  <= rake_wq[f*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      open_q <= 1'b0;
      offset_q <= 7'd0;
      fraction_q <= 6'd0;
      for (f = 0; f < 2 * FINGERS; f = f + 1) begin
        cap_ai_q[f] <= {SAMPLE_W{1'b0}};
        cap_aq_q[f] <= {SAMPLE_W{1'b0}};
        cap_bi_q[f] <= {SAMPLE_W{1'b0}};
        cap_bq_q[f] <= {SAMPLE_W{1'b0}};
      end
    end else if (clear || !data_mode) begin
      // a frame can leave DATA inside a symbol, which must not open the next frame's first symbol
      bank_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      if (sym_cycle) open_q <= !sym_end;
      if (sym_end) bank_q <= !bank_q;
      if (open_now) begin
        offset_q   <= offset;
        fraction_q <= fraction;
      end
      for (f = 0; f < FINGERS; f = f + 1) begin
        if (sym_cycle && (lag_a[f][6:3] == cycle_index)) begin
          cap_ai_q[{bank_q, f[3:0]}] <= mf_i[lag_a[f][2:0]*SAMPLE_W+:SAMPLE_W];
          cap_aq_q[{bank_q, f[3:0]}] <= mf_q[lag_a[f][2:0]*SAMPLE_W+:SAMPLE_W];
        end
        if (sym_cycle && (lag_b[f][6:3] == cycle_index)) begin
          cap_bi_q[{bank_q, f[3:0]}] <= mf_i[lag_b[f][2:0]*SAMPLE_W+:SAMPLE_W];
          cap_bq_q[{bank_q, f[3:0]}] <= mf_q[lag_b[f][2:0]*SAMPLE_W+:SAMPLE_W];
        end
      end
    end
  end

  // one finger a cycle: select, multiply, accumulate Re(w y)
  assign term_a_wide = {{(ACC_W - PROD_W - 1) {s3_term_a_q[PROD_W]}}, s3_term_a_q};
  assign term_b_wide = {{(ACC_W - PROD_W - 1) {s3_term_b_q[PROD_W]}}, s3_term_b_q};
  // the sums start at half a soft step, so the shift below rounds instead of flooring
  assign round_half = ({{(ACC_W - 1) {1'b0}}, 1'b1} << shift) >>> 1;
  assign acc_a_next = (s3_first_q ? round_half : acc_a_q) + term_a_wide;
  assign acc_b_next = (s3_first_q ? round_half : acc_b_q) + term_b_wide;
  assign interpolated = {{8{s5_sum_a_q[ACC_W-1]}}, s5_sum_a_q} + (s5_part_q >>> 6);
  assign scaled = s6_sum_q >>> shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_run_q <= 1'b0;
      mac_index_q <= 4'd0;
      mac_bank_q <= 1'b0;
      mac_fraction_q <= 6'd0;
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
      s3_term_vld_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_last_q <= 1'b0;
      s3_term_a_q <= {(PROD_W + 1) {1'b0}};
      s3_term_b_q <= {(PROD_W + 1) {1'b0}};
      acc_a_q <= {ACC_W{1'b0}};
      acc_b_q <= {ACC_W{1'b0}};
      s3_vld_q <= 1'b0;
      s3_sum_a_q <= {ACC_W{1'b0}};
      s3_sum_b_q <= {ACC_W{1'b0}};
      s3_fraction_q <= 6'd0;
      s4_vld_q <= 1'b0;
      s4_sum_a_q <= {ACC_W{1'b0}};
      s4_step_q <= {(ACC_W + 1) {1'b0}};
      s4_fraction_q <= 6'd0;
      s5_vld_q <= 1'b0;
      s5_sum_a_q <= {ACC_W{1'b0}};
      s5_part_q <= {(ACC_W + 8) {1'b0}};
      s6_vld_q <= 1'b0;
      s6_sum_q <= {ACC_W{1'b0}};
      soft_vld_q <= 1'b0;
      soft_q <= 4'd0;
    end else if (clear) begin
      mac_run_q <= 1'b0;
      s1_vld_q <= 1'b0;
      s2_vld_q <= 1'b0;
      s3_term_vld_q <= 1'b0;
      s3_vld_q <= 1'b0;
      s4_vld_q <= 1'b0;
      s5_vld_q <= 1'b0;
      s6_vld_q <= 1'b0;
      soft_vld_q <= 1'b0;
    end else begin
      if (sym_end) begin
        mac_run_q      <= 1'b1;
        mac_index_q    <= 4'd0;
        mac_bank_q     <= bank_q;
        mac_fraction_q <= fraction_q;
      end else if (mac_run_q) begin
        mac_index_q <= mac_index_q + 1'b1;
        if (mac_index_q == CYCLE_LAST) mac_run_q <= 1'b0;
      end

      s1_vld_q <= mac_run_q;
      s1_first_q <= (mac_index_q == 4'd0);
      s1_last_q <= (mac_index_q == CYCLE_LAST);
      s1_ai_q <= cap_ai_q[{mac_bank_q, mac_index_q}];
      s1_aq_q <= cap_aq_q[{mac_bank_q, mac_index_q}];
      s1_bi_q <= cap_bi_q[{mac_bank_q, mac_index_q}];
      s1_bq_q <= cap_bq_q[{mac_bank_q, mac_index_q}];
      s1_wi_q <= ({1'b0, mac_index_q} < count_q) ? wi_q[mac_index_q] : {WEIGHT_W{1'b0}};
      s1_wq_q <= ({1'b0, mac_index_q} < count_q) ? wq_q[mac_index_q] : {WEIGHT_W{1'b0}};

      s2_vld_q <= s1_vld_q;
      s2_first_q <= s1_first_q;
      s2_last_q <= s1_last_q;
      s2_ai_q <= s1_ai_q * s1_wi_q;
      s2_aq_q <= s1_aq_q * s1_wq_q;
      s2_bi_q <= s1_bi_q * s1_wi_q;
      s2_bq_q <= s1_bq_q * s1_wq_q;

      s3_term_vld_q <= s2_vld_q;
      s3_first_q <= s2_first_q;
      s3_last_q <= s2_last_q;
      s3_term_a_q <= {s2_ai_q[PROD_W-1], s2_ai_q} - {s2_aq_q[PROD_W-1], s2_aq_q};
      s3_term_b_q <= {s2_bi_q[PROD_W-1], s2_bi_q} - {s2_bq_q[PROD_W-1], s2_bq_q};

      if (s3_term_vld_q) begin
        acc_a_q <= acc_a_next;
        acc_b_q <= acc_b_next;
      end
      s3_vld_q <= s3_term_vld_q && s3_last_q;
      if (s3_term_vld_q && s3_last_q) begin
        s3_sum_a_q <= acc_a_next;
        s3_sum_b_q <= acc_b_next;
        s3_fraction_q <= mac_fraction_q;
      end

      // linear interpolation between the two sums
      s4_vld_q <= s3_vld_q;
      if (s3_vld_q) begin
        s4_sum_a_q <= s3_sum_a_q;
        s4_step_q <= {s3_sum_b_q[ACC_W-1], s3_sum_b_q} - {s3_sum_a_q[ACC_W-1], s3_sum_a_q};
        s4_fraction_q <= s3_fraction_q;
      end

      s5_vld_q <= s4_vld_q;
      if (s4_vld_q) begin
        s5_sum_a_q <= s4_sum_a_q;
        s5_part_q <= s4_step_q * $signed({1'b0, s4_fraction_q});
      end

      s6_vld_q <= s5_vld_q;
      if (s5_vld_q) s6_sum_q <= interpolated[ACC_W-1:0];

      soft_vld_q <= s6_vld_q;
      if (s6_vld_q) begin
        soft_q <= (scaled > SOFT_HI) ? SOFT_HI[3:0] :
            (scaled < SOFT_LO) ? SOFT_LO[3:0] : scaled[3:0];
      end
    end
  end

  assign soft_vld   = soft_vld_q;
  assign soft_value = soft_q;

endmodule
