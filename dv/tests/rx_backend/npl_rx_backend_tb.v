module npl_rx_backend_tb #(
    parameter CIR_TAPS = 1016
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 srst,
    input  wire [        255:0] cfg_cir,
    input  wire [        255:0] cfg_sfd,
    input  wire [        255:0] cfg_fp,
    input  wire [        255:0] cfg_frm,
    input  wire [         31:0] hif_sfd_tbl,
    input  wire                 rrc_rx_arm,
    input  wire                 rrc_rx_stop,
    input  wire                 rrc_abort,
    input  wire                 acq_mf_vld,
    input  wire [        143:0] acq_mf_i,
    input  wire [        143:0] acq_mf_q,
    input  wire [          9:0] acq_mf_tap,
    input  wire [        287:0] acq_seg_i,
    input  wire [        287:0] acq_seg_q,
    input  wire                 acq_det,
    input  wire                 trk_lock,
    input  wire                 trk_slip,
    input  wire                 trk_slip_dir,
    input  wire                 trk_ppm_vld,
    input  wire [         15:0] trk_ppm,
    input  wire                 pay_rx_phr_vld,
    input  wire                 pay_rx_phr_ok,
    input  wire                 pay_rx_done,
    input  wire                 hif_cir_rd,
    input  wire                 hif_cir_bank,
    input  wire [          9:0] hif_cir_tap,
    output wire [         39:0] sfd_systime,
    output wire [          2:0] sfd_phase,
    output wire [          1:0] sfd_mf_mode,
    output wire                 sfd_commit_vld,
    output wire                 sfd_commit,
    output wire                 sfd_sfd_det,
    output wire                 sfd_fp_start,
    output wire                 sfd_fp_bank,
    output wire                 sfd_rx_end,
    output wire [          3:0] sfd_rx_status,
    output wire                 sfd_ts_vld,
    output wire [         39:0] sfd_ts,
    output wire                 fp_busy,
    output wire                 fp_done,
    output wire                 fp_bank,
    output wire [          9:0] fp_tap,
    output wire [          6:0] fp_frac,
    output wire [          9:0] fp_peak_tap,
    output wire                 fp_rake_vld,
    output wire [          4:0] fp_rake_n,
    output wire [        159:0] fp_rake_tap,
    output wire                 cir_hif_rvld,
    output wire [         31:0] cir_hif_rdata,
    output wire [          1:0] cir_busy,
    output wire [          3:0] cir_exp_pre,
    output wire [          3:0] cir_exp_sts
);

  wire         cir_d_vld;
  wire [191:0] cir_d_i;
  wire [191:0] cir_d_q;
  wire [  9:0] cir_d_tap;
  wire         cir_fp_rvld;
  wire [255:0] cir_fp_rdata;
  wire [127:0] cir_stat;
  wire         sfd_frame_active;
  wire         sfd_zk_vld;
  wire [ 21:0] sfd_zk_i;
  wire [ 21:0] sfd_zk_q;
  wire         sfd_zk_commit;
  wire         sfd_data_sym;
  wire [127:0] sfd_stat;
  wire         fp_cir_rd;
  wire         fp_cir_bank;
  wire [  6:0] fp_cir_row;
  wire [ 15:0] fp_fp_pow;
  wire [ 15:0] fp_peak_pow;
  wire [ 15:0] fp_noise;
  wire         fp_mpath;
  wire         fp_nlos;
  wire [127:0] fp_rake_wi;
  wire [127:0] fp_rake_wq;
  wire [ 17:0] fp_sts_time;
  wire [ 15:0] fp_sts_pow;
  wire [ 15:0] fp_sts_peak;
  wire         fp_present;
  wire         fp_joint;
  wire [127:0] fp_stat;

  npl_cir #(
      .CIR_TAPS(CIR_TAPS)
  ) u_cir (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .cfg           (cfg_cir),
      .cfg_frm       (cfg_frm),
      .sfd_phase     (sfd_phase),
      .acq_mf_vld    (acq_mf_vld),
      .acq_mf_i      (acq_mf_i),
      .acq_mf_q      (acq_mf_q),
      .acq_mf_tap    (acq_mf_tap),
      .acq_seg_i     (acq_seg_i),
      .acq_seg_q     (acq_seg_q),
      .sfd_commit_vld(sfd_commit_vld),
      .sfd_commit    (sfd_commit),
      .fp_cir_rd     (fp_cir_rd),
      .fp_cir_bank   (fp_cir_bank),
      .fp_cir_row    (fp_cir_row),
      .fp_busy       (fp_busy),
      .hif_cir_rd    (hif_cir_rd),
      .hif_cir_bank  (hif_cir_bank),
      .hif_cir_tap   (hif_cir_tap),
      .cir_d_vld     (cir_d_vld),
      .cir_d_i       (cir_d_i),
      .cir_d_q       (cir_d_q),
      .cir_d_tap     (cir_d_tap),
      .cir_fp_rvld   (cir_fp_rvld),
      .cir_fp_rdata  (cir_fp_rdata),
      .cir_hif_rvld  (cir_hif_rvld),
      .cir_hif_rdata (cir_hif_rdata),
      .cir_busy      (cir_busy),
      .cir_exp_pre   (cir_exp_pre),
      .cir_exp_sts   (cir_exp_sts),
      .cir_stat      (cir_stat)
  );

  npl_sfd #(
      .CIR_TAPS(CIR_TAPS)
  ) u_sfd (
      .clk             (clk),
      .rst_n           (rst_n),
      .srst            (srst),
      .cfg             (cfg_sfd),
      .cfg_frm         (cfg_frm),
      .hif_sfd_tbl     (hif_sfd_tbl),
      .rrc_rx_arm      (rrc_rx_arm),
      .rrc_rx_stop     (rrc_rx_stop),
      .rrc_abort       (rrc_abort),
      .acq_mf_vld      (acq_mf_vld),
      .acq_mf_i        (acq_mf_i),
      .acq_mf_q        (acq_mf_q),
      .acq_mf_tap      (acq_mf_tap),
      .acq_det         (acq_det),
      .trk_lock        (trk_lock),
      .trk_slip        (trk_slip),
      .trk_slip_dir    (trk_slip_dir),
      .trk_fill        (7'd0),
      .trk_peak_tap    (10'd64),
      .trk_ppm_vld     (trk_ppm_vld),
      .trk_ppm         (trk_ppm),
      .fp_done         (fp_done),
      .fp_bank         (fp_bank),
      .fp_tap          (fp_tap),
      .fp_frac         (fp_frac),
      .fp_joint        (fp_joint),
      .sts_chk_done    (1'b0),
      .pay_rx_phr_vld  (pay_rx_phr_vld),
      .pay_rx_phr_ok   (pay_rx_phr_ok),
      .pay_rx_len      (7'd0),
      .pay_rx_done     (pay_rx_done),
      .sfd_systime     (sfd_systime),
      .sfd_phase       (sfd_phase),
      .sfd_mf_mode     (sfd_mf_mode),
      .sfd_frame_active(sfd_frame_active),
      .sfd_commit_vld  (sfd_commit_vld),
      .sfd_commit      (sfd_commit),
      .sfd_zk_vld      (sfd_zk_vld),
      .sfd_zk_i        (sfd_zk_i),
      .sfd_zk_q        (sfd_zk_q),
      .sfd_zk_commit   (sfd_zk_commit),
      .sfd_zk_diff_i   (),
      .sfd_zk_diff_q   (),
      .sfd_zk_noise_i  (),
      .sfd_zk_noise_q  (),
      .sfd_zk_split    (),
      .sfd_sfd_det     (sfd_sfd_det),
      .sfd_fp_start    (sfd_fp_start),
      .sfd_fp_bank     (sfd_fp_bank),
      .sfd_data_sym    (sfd_data_sym),
      .sfd_rx_end      (sfd_rx_end),
      .sfd_rx_status   (sfd_rx_status),
      .sfd_ts_vld      (sfd_ts_vld),
      .sfd_ts          (sfd_ts),
      .sfd_stat        (sfd_stat)
  );

  npl_fp #(
      .CIR_TAPS(CIR_TAPS)
  ) u_fp (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .rrc_abort   (rrc_abort),
      .cfg         (cfg_fp),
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
      .fp_joint    (fp_joint),
      .fp_stat     (fp_stat)
  );

endmodule
