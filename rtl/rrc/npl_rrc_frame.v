module npl_rrc_frame (
    clk,
    rst_n,
    clear,
    capture,
    detected,
    sts_expected,
    sfd_ts,
    sfd_ts_vld,
    sfd_ts_joint,
    trk_ppm_vld,
    trk_ppm,
    trk_ppm_full,
    trk_ppm_src,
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
    fp_joint,
    sts_chk_done,
    sts_fail,
    sts_chk_res,
    sts_fp_delta,
    pay_rx_phr_vld,
    pay_rx_phr,
    pay_rx_phr_ok,
    pay_rx_done,
    pay_rx_crc_ok,
    pay_rx_len,
    fe_clip_evt,
    res_ts,
    res_ppm,
    res_ppm_full,
    res_ppm_src,
    res_fp_joint,
    res_sts_chk,
    res_fp_tap,
    res_fp_frac,
    res_peak_tap,
    res_fp_pow,
    res_peak_pow,
    res_noise,
    res_mpath,
    res_nlos,
    res_clip,
    res_sts_fail,
    res_sts_delta,
    res_phr_seen,
    res_phr_ok,
    res_phr,
    res_done_seen,
    res_crc_ok,
    res_len
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire capture;
  input wire detected;
  input wire sts_expected;
  input wire [NPL_TS_W-1:0] sfd_ts;
  input wire sfd_ts_vld;
  input wire sfd_ts_joint;
  input wire trk_ppm_vld;
  input wire [NPL_PPM_W-1:0] trk_ppm;
  input wire trk_ppm_full;
  input wire [NPL_PPM_SRC_W-1:0] trk_ppm_src;
  input wire fp_done;
  input wire fp_bank;
  input wire [NPL_TAP_W-1:0] fp_tap;
  input wire [NPL_FRAC_W-1:0] fp_frac;
  input wire [NPL_TAP_W-1:0] fp_peak_tap;
  input wire [NPL_POW_W-1:0] fp_fp_pow;
  input wire [NPL_POW_W-1:0] fp_peak_pow;
  input wire [NPL_POW_W-1:0] fp_noise;
  input wire fp_mpath;
  input wire fp_nlos;
  input wire fp_joint;
  input wire sts_chk_done;
  input wire sts_fail;
  input wire [NPL_STS_CHK_W-1:0] sts_chk_res;
  input wire [15:0] sts_fp_delta;
  input wire pay_rx_phr_vld;
  input wire [NPL_PHR_W-1:0] pay_rx_phr;
  input wire pay_rx_phr_ok;
  input wire pay_rx_done;
  input wire pay_rx_crc_ok;
  input wire [6:0] pay_rx_len;
  input wire fe_clip_evt;
  output reg [NPL_TS_W-1:0] res_ts;
  output reg [NPL_PPM_W-1:0] res_ppm;
  output reg res_ppm_full;
  output reg [NPL_PPM_SRC_W-1:0] res_ppm_src;
  output reg res_fp_joint;
  output wire [NPL_STS_CHK_W-1:0] res_sts_chk;
  output reg [NPL_TAP_W-1:0] res_fp_tap;
  output reg [NPL_FRAC_W-1:0] res_fp_frac;
  output reg [NPL_TAP_W-1:0] res_peak_tap;
  output reg [NPL_POW_W-1:0] res_fp_pow;
  output reg [NPL_POW_W-1:0] res_peak_pow;
  output reg [NPL_POW_W-1:0] res_noise;
  output reg res_mpath;
  output reg res_nlos;
  output reg res_clip;
  output wire res_sts_fail;
  output reg [15:0] res_sts_delta;
  output reg res_phr_seen;
  output reg res_phr_ok;
  output reg [NPL_PHR_W-1:0] res_phr;
  output reg res_done_seen;
  output reg res_crc_ok;
  output reg [6:0] res_len;

  // first path of the STS run, taken into the record when the timestamp used it
  reg [NPL_TAP_W-1:0] joint_tap;
  reg [NPL_FRAC_W-1:0] joint_frac;
  reg [NPL_POW_W-1:0] joint_fp_pow;
  reg joint_nlos;

  reg [NPL_STS_CHK_W-1:0] sts_chk_q;
  reg sts_fail_q;
  reg sts_seen;
  reg ts_seen;

  // A frame with an STS whose timestamp came without a check is recorded UNVERIFIED.
  wire sts_missing = sts_expected & ts_seen & ~sts_seen;
  assign res_sts_chk = sts_seen ? sts_chk_q : sts_missing ? NPL_STS_CHK_UNVERIFIED : NPL_STS_CHK_NONE;
  assign res_sts_fail = sts_seen ? sts_fail_q : sts_missing;

  // FAIL and UNVERIFIED both give the STS_FAIL flag and status
  wire sts_chk_fail = (sts_chk_res == NPL_STS_CHK_FAIL) | (sts_chk_res == NPL_STS_CHK_UNVERIFIED);
  wire unused_sts_fail = sts_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ts <= {NPL_TS_W{1'b0}};
      res_ppm <= {NPL_PPM_W{1'b0}};
      res_ppm_full <= 1'b0;
      res_ppm_src <= NPL_PPM_SRC_COARSE;
      res_fp_joint <= 1'b0;
      sts_chk_q <= NPL_STS_CHK_NONE;
      sts_seen <= 1'b0;
      ts_seen <= 1'b0;
      joint_tap <= {NPL_TAP_W{1'b0}};
      joint_frac <= {NPL_FRAC_W{1'b0}};
      joint_fp_pow <= {NPL_POW_W{1'b0}};
      joint_nlos <= 1'b0;
      res_fp_tap <= {NPL_TAP_W{1'b0}};
      res_fp_frac <= {NPL_FRAC_W{1'b0}};
      res_peak_tap <= {NPL_TAP_W{1'b0}};
      res_fp_pow <= {NPL_POW_W{1'b0}};
      res_peak_pow <= {NPL_POW_W{1'b0}};
      res_noise <= {NPL_POW_W{1'b0}};
      res_mpath <= 1'b0;
      res_nlos <= 1'b0;
      res_clip <= 1'b0;
      sts_fail_q <= 1'b0;
      res_sts_delta <= 16'd0;
      res_phr_seen <= 1'b0;
      res_phr_ok <= 1'b0;
      res_phr <= {NPL_PHR_W{1'b0}};
      res_done_seen <= 1'b0;
      res_crc_ok <= 1'b0;
      res_len <= 7'd0;
    end else if (clear) begin
      res_ts <= {NPL_TS_W{1'b0}};
      res_ppm <= {NPL_PPM_W{1'b0}};
      res_ppm_full <= 1'b0;
      res_ppm_src <= NPL_PPM_SRC_COARSE;
      res_fp_joint <= 1'b0;
      sts_chk_q <= NPL_STS_CHK_NONE;
      sts_seen <= 1'b0;
      ts_seen <= 1'b0;
      joint_tap <= {NPL_TAP_W{1'b0}};
      joint_frac <= {NPL_FRAC_W{1'b0}};
      joint_fp_pow <= {NPL_POW_W{1'b0}};
      joint_nlos <= 1'b0;
      res_fp_tap <= {NPL_TAP_W{1'b0}};
      res_fp_frac <= {NPL_FRAC_W{1'b0}};
      res_peak_tap <= {NPL_TAP_W{1'b0}};
      res_fp_pow <= {NPL_POW_W{1'b0}};
      res_peak_pow <= {NPL_POW_W{1'b0}};
      res_noise <= {NPL_POW_W{1'b0}};
      res_mpath <= 1'b0;
      res_nlos <= 1'b0;
      res_clip <= 1'b0;
      sts_fail_q <= 1'b0;
      res_sts_delta <= 16'd0;
      res_phr_seen <= 1'b0;
      res_phr_ok <= 1'b0;
      res_phr <= {NPL_PHR_W{1'b0}};
      res_done_seen <= 1'b0;
      res_crc_ok <= 1'b0;
      res_len <= 7'd0;
    end else if (capture) begin
      if (sfd_ts_vld) begin
        ts_seen <= 1'b1;
        res_ts <= sfd_ts;
        res_fp_joint <= sfd_ts_joint;
        if (sfd_ts_joint) begin
          res_fp_tap <= joint_tap;
          res_fp_frac <= joint_frac;
          res_fp_pow <= joint_fp_pow;
          res_nlos <= joint_nlos;
        end
      end
      if (fp_done & (fp_bank == NPL_BANK_STS) & fp_joint & detected) begin
        joint_tap <= fp_tap;
        joint_frac <= fp_frac;
        joint_fp_pow <= fp_fp_pow;
        joint_nlos <= fp_nlos;
      end
      if (trk_ppm_vld) begin
        res_ppm <= trk_ppm;
        res_ppm_full <= trk_ppm_full;
        res_ppm_src <= trk_ppm_src;
      end
      if (fp_done & (fp_bank == NPL_BANK_PRE)) begin
        res_fp_tap <= fp_tap;
        res_fp_frac <= fp_frac;
        res_peak_tap <= fp_peak_tap;
        res_fp_pow <= fp_fp_pow;
        res_peak_pow <= fp_peak_pow;
        res_noise <= fp_noise;
        res_mpath <= fp_mpath;
        res_nlos <= fp_nlos;
      end
      if (fe_clip_evt) begin
        res_clip <= 1'b1;
      end
      if (sts_chk_done & detected) begin
        sts_seen      <= 1'b1;
        sts_fail_q    <= sts_chk_fail;
        sts_chk_q     <= sts_chk_res;
        res_sts_delta <= sts_fp_delta;
      end
      if (pay_rx_phr_vld) begin
        res_phr_seen <= 1'b1;
        res_phr_ok <= pay_rx_phr_ok;
        res_phr <= pay_rx_phr;
      end
      if (pay_rx_done) begin
        res_done_seen <= 1'b1;
        res_crc_ok <= pay_rx_crc_ok;
        res_len <= pay_rx_len;
      end
    end
  end

endmodule
