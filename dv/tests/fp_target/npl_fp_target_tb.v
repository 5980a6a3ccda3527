module npl_fp_target_tb #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    rrc_abort,
    cfg,
    delta_max,
    ratio_log2,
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
    fp_stat,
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
    fail_presence
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire rrc_abort;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_STS_DELTA_MAX_W-1:0] delta_max;
  input wire [NPL_STS_RATIO_LOG2_W-1:0] ratio_log2;
  input wire sfd_fp_start;
  input wire sfd_fp_bank;
  input wire cir_fp_rvld;
  input wire [NPL_LANES*2*NPL_CIR_W-1:0] cir_fp_rdata;
  input wire [NPL_EXP_W-1:0] cir_exp_pre;
  input wire [NPL_EXP_W-1:0] cir_exp_sts;
  output wire fp_cir_rd;
  output wire fp_cir_bank;
  output wire [NPL_TAP_W-4:0] fp_cir_row;
  output wire fp_busy;
  output wire fp_done;
  output wire fp_bank;
  output wire [NPL_TAP_W-1:0] fp_tap;
  output wire [NPL_FRAC_W-1:0] fp_frac;
  output wire [NPL_TAP_W-1:0] fp_peak_tap;
  output wire [NPL_POW_W-1:0] fp_fp_pow;
  output wire [NPL_POW_W-1:0] fp_peak_pow;
  output wire [NPL_POW_W-1:0] fp_noise;
  output wire fp_mpath;
  output wire fp_nlos;
  output wire fp_rake_vld;
  output wire [4:0] fp_rake_n;
  output wire [NPL_RAKE_N*NPL_TAP_W-1:0] fp_rake_tap;
  output wire [NPL_RAKE_N*NPL_RAKE_W-1:0] fp_rake_wi;
  output wire [NPL_RAKE_N*NPL_RAKE_W-1:0] fp_rake_wq;
  output wire [NPL_STS_BITS-1:0] fp_stat;
  output wire [NPL_TAP_W+NPL_TICK_CHIP_LOG2:0] fp_sts_time;
  output wire [NPL_POW_W-1:0] fp_sts_pow;
  output wire [NPL_POW_W-1:0] fp_sts_peak;
  output wire fp_present;
  output wire fp_sts_weak;
  output wire fp_joint;
  output wire chk_done;
  output wire [NPL_STS_CHK_W-1:0] chk_res;
  output wire chk_fail;
  output wire fail_delta;
  output wire fail_power;
  output wire fail_presence;

  wire [15:0] fp_delta;
  wire [NPL_POW_W-1:0] fp_ref_pow;
  wire sts_alone;

  npl_fp #(
      .CIR_TAPS(CIR_TAPS)
  ) u_fp (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .rrc_abort   (rrc_abort),
      .cfg         (cfg),
      .sfd_fp_start(sfd_fp_start),
      .sfd_fp_bank (sfd_fp_bank),
      .cir_fp_rvld (cir_fp_rvld),
      .cir_fp_rdata(cir_fp_rdata),
      .cir_exp_pre (cir_exp_pre),
      .cir_exp_sts (cir_exp_sts),
      .fp_cir_rd   (fp_cir_rd),
      .fp_cir_bank (fp_cir_bank),
      .fp_cir_row  (fp_cir_row),
      .fp_busy     (fp_busy),
      .fp_done     (fp_done),
      .fp_bank     (fp_bank),
      .fp_tap      (fp_tap),
      .fp_frac     (fp_frac),
      .fp_peak_tap (fp_peak_tap),
      .fp_fp_pow   (fp_fp_pow),
      .fp_peak_pow (fp_peak_pow),
      .fp_noise    (fp_noise),
      .fp_mpath    (fp_mpath),
      .fp_nlos     (fp_nlos),
      .fp_rake_vld (fp_rake_vld),
      .fp_rake_n   (fp_rake_n),
      .fp_rake_tap (fp_rake_tap),
      .fp_rake_wi  (fp_rake_wi),
      .fp_rake_wq  (fp_rake_wq),
      .fp_sts_time (fp_sts_time),
      .fp_sts_pow  (fp_sts_pow),
      .fp_sts_peak (fp_sts_peak),
      .fp_present  (fp_present),
      .fp_sts_weak (fp_sts_weak),
      .fp_ref_pow  (fp_ref_pow),
      .fp_joint    (fp_joint),
      .fp_stat     (fp_stat)
  );

  npl_sts_consist u_consist (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (srst || rrc_abort),
      .delta_max  (delta_max),
      .ratio_log2 (ratio_log2),
      .fp_done    (fp_done),
      .fp_bank    (fp_bank),
      .fp_tap     (fp_tap),
      .fp_frac    (fp_frac),
      .fp_fp_pow  (fp_fp_pow),
      .fp_ref_pow (fp_ref_pow),
      .fp_sts_time(fp_sts_time),
      .fp_sts_pow (fp_sts_pow),
      .fp_sts_peak(fp_sts_peak),
      .fp_present (fp_present),
      .fp_sts_weak(fp_sts_weak),
      .fp_joint   (fp_joint),
      .chk_done   (chk_done),
      .chk_res    (chk_res),
      .chk_fail   (chk_fail),
      .fail_delta (fail_delta),
      .fail_power (fail_power),
      .fail_presence(fail_presence),
      .fp_delta   (fp_delta),
      .sts_alone  (sts_alone)
  );

  wire unused_outputs = &{1'b0, fp_delta, sts_alone, 1'b0};

endmodule
