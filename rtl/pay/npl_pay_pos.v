module npl_pay_pos (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire [ 2:0] phase,
    input  wire        track,
    input  wire        commit_vld,
    input  wire        commit,
    input  wire        slip,
    input  wire        slip_dir,
    input  wire [41:0] drift_rate,
    output reg  [ 6:0] offset,
    output reg  [ 5:0] fraction
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"

  localparam SAMPLE_W = 40;
  localparam PHASE_W = 48;
  localparam DIFF_SHIFT = 30;
  localparam DIFF_W = PHASE_W - DIFF_SHIFT;
  localparam COUNT_W = 8;
  localparam SUM_W = DIFF_W + COUNT_W;
  localparam [PHASE_W-1:0] ONE_SAMPLE = 1 << SAMPLE_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam FRACTION_LSB = SAMPLE_W - 6;
  localparam POS_W = 13;

  // sampling phase of the realigner output, 2^-40 sample, modulo 256 samples
  reg  [PHASE_W-1:0] phase_q;
  wire [PHASE_W-1:0] rate_step = {{(PHASE_W - 42) {drift_rate[41]}}, drift_rate};
  wire [PHASE_W-1:0] slip_step = !slip ? {PHASE_W{1'b0}} : slip_dir ? ONE_SAMPLE : -ONE_SAMPLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= {PHASE_W{1'b0}};
    else phase_q <= phase_q + rate_step + slip_step;
  end

  // phase summed over the committed symbols, against the first of them
  reg  [PHASE_W-1:0] base_q;
  reg  [  SUM_W-1:0] sum_q;
  reg  [COUNT_W-1:0] count_q;
  wire               idle = (phase == NPL_PH_IDLE) || (phase == NPL_PH_SEARCH);
  wire               take = commit_vld && commit && (count_q != COUNT_MAX);
  wire [PHASE_W-1:0] from_base = phase_q - base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q  <= {PHASE_W{1'b0}};
      sum_q   <= {SUM_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (clear || idle) begin
      sum_q   <= {SUM_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (take) begin
      if (count_q == {COUNT_W{1'b0}}) base_q <= phase_q;
      else sum_q <= sum_q + {{COUNT_W{from_base[PHASE_W-1]}}, from_base[PHASE_W-1:DIFF_SHIFT]};
      count_q <= count_q + 1'b1;
    end
  end

  // mean of the sum by long division, one bit a cycle, when the STS begins
  localparam DIV_STEPS = SUM_W;
  reg                 div_run_q;
  reg  [         5:0] div_left_q;
  reg  [   SUM_W-1:0] div_rem_q;
  reg  [   SUM_W-1:0] div_num_q;
  reg  [   SUM_W-2:0] div_quot_q;
  reg                 div_neg_q;
  reg                 centre_vld_q;
  reg  [   POS_W-1:0] centre_q;
  reg                 sts_q;
  wire                sts_now = (phase == NPL_PH_STS);
  wire [   SUM_W-1:0] sum_abs = sum_q[SUM_W-1] ? -sum_q : sum_q;
  wire [     SUM_W:0] rem_shift = {div_rem_q, div_num_q[SUM_W-1]};
  wire [     SUM_W:0] rem_try = rem_shift - {{(SUM_W + 1 - COUNT_W) {1'b0}}, count_q};
  wire                rem_fits = !rem_try[SUM_W];
  wire [   SUM_W-1:0] quot_next = {div_quot_q, rem_fits};
  // the mean never exceeds the largest difference, so its upper bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SUM_W-1:0] mean = div_neg_q ? -quot_next : quot_next;
  wire [ PHASE_W-1:0] centre = base_q + {mean[DIFF_W-1:0], {DIFF_SHIFT{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_q        <= 1'b0;
      div_run_q    <= 1'b0;
      div_left_q   <= 6'd0;
      div_rem_q    <= {SUM_W{1'b0}};
      div_num_q    <= {SUM_W{1'b0}};
      div_quot_q   <= {(SUM_W - 1) {1'b0}};
      div_neg_q    <= 1'b0;
      centre_vld_q <= 1'b0;
      centre_q     <= {POS_W{1'b0}};
    end else if (clear || idle) begin
      sts_q        <= 1'b0;
      div_run_q    <= 1'b0;
      centre_vld_q <= 1'b0;
    end else begin
      sts_q <= sts_now;
      if (sts_now && !sts_q && (count_q != {COUNT_W{1'b0}})) begin
        div_run_q  <= 1'b1;
        div_left_q <= DIV_STEPS[5:0];
        div_rem_q  <= {SUM_W{1'b0}};
        div_num_q  <= sum_abs;
        div_quot_q <= {(SUM_W - 1) {1'b0}};
        div_neg_q  <= sum_q[SUM_W-1];
      end else if (div_run_q) begin
        div_rem_q  <= rem_fits ? rem_try[SUM_W-1:0] : rem_shift[SUM_W-1:0];
        div_num_q  <= {div_num_q[SUM_W-2:0], 1'b0};
        div_quot_q <= quot_next[SUM_W-2:0];
        div_left_q <= div_left_q - 1'b1;
        if (div_left_q == 6'd1) begin
          div_run_q    <= 1'b0;
          centre_vld_q <= 1'b1;
          centre_q     <= centre[FRACTION_LSB+:POS_W] + centre[FRACTION_LSB-1];
        end
      end
    end
  end

  // Position of the data against the finger lags, rounded to 1/64 chip before it is split, so
  // that the fraction always lies in [0, 63].
  reg                 track_q;
  wire [   POS_W-1:0] phase_now = phase_q[FRACTION_LSB+:POS_W] + phase_q[FRACTION_LSB-1];
  wire [   POS_W-1:0] position = centre_q - phase_now;
  wire                use_position = track_q && centre_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) track_q <= 1'b0;
    else if (clear || idle) track_q <= 1'b0;
    else if (sts_now && !sts_q) track_q <= track;
  end

  // registered to keep the subtraction off the capture path of the rake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset   <= 7'd0;
      fraction <= 6'd0;
    end else begin
      offset   <= use_position ? position[POS_W-1:6] : 7'd0;
      fraction <= use_position ? position[5:0] : 6'd0;
    end
  end

endmodule
