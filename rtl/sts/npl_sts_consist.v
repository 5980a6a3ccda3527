module npl_sts_consist (
    clk,
    rst_n,
    clear,
    delta_max,
    ratio_log2,
    fp_done,
    fp_bank,
    fp_tap,
    fp_frac,
    fp_fp_pow,
    fp_ref_pow,
    fp_sts_time,
    fp_sts_pow,
    fp_sts_peak,
    fp_present,
    fp_sts_weak,
    fp_joint,
    chk_done,
    chk_res,
    chk_fail,
    fail_delta,
    fail_power,
    fail_presence,
    fp_delta,
    sts_alone
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sts_regs.vh"

  localparam TIME_W = NPL_TAP_W + NPL_TICK_CHIP_LOG2 + 1;
  localparam DELTA_W = TIME_W + 1;
  localparam PRODUCT_W = 2 * NPL_POW_W;
  localparam SCALED_W = PRODUCT_W + 15;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [NPL_STS_DELTA_MAX_W-1:0] delta_max;
  input wire [NPL_STS_RATIO_LOG2_W-1:0] ratio_log2;
  input wire fp_done;
  input wire fp_bank;
  input wire [NPL_TAP_W-1:0] fp_tap;
  input wire [NPL_FRAC_W-1:0] fp_frac;
  input wire [NPL_POW_W-1:0] fp_fp_pow;
  input wire [NPL_POW_W-1:0] fp_ref_pow;
  input wire signed [TIME_W-1:0] fp_sts_time;
  input wire [NPL_POW_W-1:0] fp_sts_pow;
  input wire [NPL_POW_W-1:0] fp_sts_peak;
  input wire fp_present;
  input wire fp_sts_weak;
  input wire fp_joint;
  output reg chk_done;
  output reg [NPL_STS_CHK_W-1:0] chk_res;
  output reg chk_fail;
  output reg fail_delta;
  output reg fail_power;
  output reg fail_presence;
  output reg [15:0] fp_delta;
  output reg sts_alone;

  reg pre_have_q;
  reg signed [TIME_W-1:0] pre_time_q;
  reg check_s1;
  reg absent_s1;
  reg weak_s1;
  reg alone_s1;
  reg signed [DELTA_W-1:0] delta_s1;
  reg signed [DELTA_W-1:0] joint_delta_s1;
  reg [PRODUCT_W-1:0] sts_product_s1;
  reg [PRODUCT_W-1:0] pre_product_s1;

  // first-path time within the bank, 128 tap + frac ticks
  wire signed [TIME_W-1:0] fp_time = $signed(
      {1'b0, fp_tap, {NPL_TICK_CHIP_LOG2{1'b0}}}
  ) + $signed(
      {{(TIME_W - NPL_FRAC_W) {fp_frac[NPL_FRAC_W-1]}}, fp_frac}
  );
  wire pre_done = fp_done && (fp_bank == NPL_BANK_PRE);
  wire sts_done = fp_done && (fp_bank == NPL_BANK_STS);

  // sts ratio below the preamble ratio times 2^-r, cross-multiplied
  wire [SCALED_W-1:0] sts_scaled = {15'd0, sts_product_s1} << ratio_log2;
  wire signed [DELTA_W-1:0] delta_limit = $signed(
      {{(DELTA_W - NPL_STS_DELTA_MAX_W) {1'b0}}, delta_max}
  );
  wire signed [DELTA_W-1:0] delta_high = 32767;
  wire signed [DELTA_W-1:0] delta_low = -32768;
  wire too_late = (delta_s1 > delta_limit) || (joint_delta_s1 > delta_limit);
  wire too_weak = sts_scaled < {15'd0, pre_product_s1};
  wire failed = too_late || too_weak || absent_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_have_q <= 1'b0;
      pre_time_q <= {TIME_W{1'b0}};
      check_s1 <= 1'b0;
      absent_s1 <= 1'b0;
      weak_s1 <= 1'b0;
      alone_s1 <= 1'b0;
      delta_s1 <= {DELTA_W{1'b0}};
      joint_delta_s1 <= {DELTA_W{1'b0}};
      sts_product_s1 <= {PRODUCT_W{1'b0}};
      pre_product_s1 <= {PRODUCT_W{1'b0}};
      chk_done <= 1'b0;
      chk_res <= NPL_STS_CHK_NONE;
      chk_fail <= 1'b0;
      fail_delta <= 1'b0;
      fail_power <= 1'b0;
      fail_presence <= 1'b0;
      fp_delta <= 16'd0;
      sts_alone <= 1'b0;
    end else begin
      check_s1  <= 1'b0;
      chk_done  <= 1'b0;
      sts_alone <= 1'b0;

      if (clear) begin
        pre_have_q <= 1'b0;
      end else if (pre_done) begin
        pre_have_q <= 1'b1;
        pre_time_q <= fp_time;
      end else if (sts_done) begin
        pre_have_q <= 1'b0;
        check_s1 <= 1'b1;
        alone_s1 <= !pre_have_q;
        sts_alone <= !pre_have_q;
        absent_s1 <= !fp_present;
        weak_s1 <= fp_sts_weak;
        delta_s1 <= fp_sts_time - pre_time_q;
        // The timestamp takes a joint first path, which preamble-only energy can pull ahead
        // of the STS bank's own path, so the STS path is held against it as well.
        joint_delta_s1 <= fp_joint ? fp_sts_time - fp_time : fp_sts_time - pre_time_q;
        sts_product_s1 <= fp_sts_pow * fp_ref_pow;
        pre_product_s1 <= fp_fp_pow * fp_sts_peak;
      end

      // An STS run without the preamble run of its frame has nothing to check against.
      if (check_s1 && !clear) begin
        chk_done      <= 1'b1;
        chk_fail      <= alone_s1 || failed;
        fail_delta    <= too_late && !alone_s1;
        fail_power    <= too_weak && !alone_s1;
        fail_presence <= absent_s1 && !alone_s1;
        if (alone_s1 || (failed && weak_s1)) chk_res <= NPL_STS_CHK_UNVERIFIED;
        else if (failed) chk_res <= NPL_STS_CHK_FAIL;
        else chk_res <= NPL_STS_CHK_PASS;
        if (delta_s1 > delta_high) fp_delta <= 16'h7FFF;
        else if (delta_s1 < delta_low) fp_delta <= 16'h8000;
        else fp_delta <= delta_s1[15:0];
      end
    end
  end

endmodule
