module tb_trk #(
    parameter CIR_TAPS = 1016
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srst,
    input  wire [255:0] cfg,
    input  wire [255:0] cfg_frm,
    input  wire [  7:0] hif_cmd,
    input  wire         fe_vld,
    input  wire [ 79:0] fe_i,
    input  wire [ 79:0] fe_q,
    input  wire [  2:0] sfd_phase,
    input  wire         acq_det,
    input  wire [  9:0] acq_det_tap,
    input  wire [  4:0] acq_det_bin,
    input  wire [ 23:0] acq_det_diff_i,
    input  wire [ 23:0] acq_det_diff_q,
    input  wire [ 71:0] acq_det_qsum_i,
    input  wire [ 71:0] acq_det_qsum_q,
    input  wire         sfd_zk_vld,
    input  wire [ 21:0] sfd_zk_i,
    input  wire [ 21:0] sfd_zk_q,
    input  wire         sfd_zk_commit,
    input  wire         sfd_sfd_det,
    output wire         trk_vld,
    output wire [ 79:0] trk_i,
    output wire [ 79:0] trk_q,
    output wire [  9:0] trk_tap,
    output wire         trk_slip,
    output wire         trk_slip_dir,
    output wire         trk_lock,
    output wire         trk_ppm_vld,
    output wire [ 15:0] trk_ppm,
    output wire [  7:0] trk_trim,
    output wire [127:0] trk_stat,
    input  wire         atan_start,
    input  wire [ 23:0] atan_re,
    input  wire [ 23:0] atan_im,
    output wire         atan_done,
    output wire [ 15:0] atan_angle
);

  npl_trk #(
      .CIR_TAPS(CIR_TAPS)
  ) u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .cfg           (cfg),
      .cfg_frm       (cfg_frm),
      .hif_cmd       (hif_cmd),
      .rrc_trim_hold (1'b0),
      .fe_vld        (fe_vld),
      .fe_i          (fe_i),
      .fe_q          (fe_q),
      .sfd_phase     (sfd_phase),
      .acq_det       (acq_det),
      .acq_det_tap   (acq_det_tap),
      .acq_det_bin   (acq_det_bin),
      .acq_det_diff_i(acq_det_diff_i),
      .acq_det_diff_q(acq_det_diff_q),
      .acq_det_qsum_i(acq_det_qsum_i),
      .acq_det_qsum_q(acq_det_qsum_q),
      .sfd_zk_vld    (sfd_zk_vld),
      .sfd_zk_i      (sfd_zk_i),
      .sfd_zk_q      (sfd_zk_q),
      .sfd_zk_commit (sfd_zk_commit),
      .sfd_sfd_det   (sfd_sfd_det),
      .trk_vld       (trk_vld),
      .trk_i         (trk_i),
      .trk_q         (trk_q),
      .trk_tap       (trk_tap),
      .trk_slip      (trk_slip),
      .trk_slip_dir  (trk_slip_dir),
      .trk_lock      (trk_lock),
      .trk_ppm_vld   (trk_ppm_vld),
      .trk_ppm       (trk_ppm),
      .trk_trim      (trk_trim),
      .trk_stat      (trk_stat)
  );

  npl_trk_atan #(
      .IN_W (24),
      .ANG_W(16)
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

endmodule
