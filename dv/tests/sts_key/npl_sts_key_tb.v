module npl_sts_key_tb #(
    parameter SESSIONS = 8,
    parameter CIR_TAPS = 1016
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    srst,
    input  wire [           255:0] cfg_sts,
    input  wire [           255:0] cfg_key,
    input  wire [           255:0] cfg_frm,
    input  wire [           895:0] hif_sts_map,
    input  wire [SESSIONS*256-1:0] hif_sess_cfg,
    input  wire [             7:0] hif_cmd,
    input  wire                    hif_key_wr,
    input  wire [             1:0] hif_key_widx,
    input  wire [            31:0] hif_key_wdata,
    input  wire                    rrc_abort,
    input  wire [    SESSIONS-1:0] rrc_blk_bound,
    input  wire                    rrc_sts_arm,
    input  wire                    rrc_sts_tx,
    input  wire [             2:0] rrc_sts_sess,
    input  wire [            31:0] rrc_sts_ctr,
    input  wire                    rrc_key_req,
    input  wire [             2:0] rrc_key_sess,
    input  wire [             1:0] rrc_key_kind,
    input  wire [           127:0] rrc_key_din,
    input  wire                    tx_sts_rd,
    output wire                    sts_tx_rdy,
    output wire                    sts_tx_pol,
    output wire                    sts_key_req,
    output wire [            31:0] sts_key_ctr,
    output wire [             2:0] sts_key_tag,
    output wire                    key_sts_gnt,
    output wire                    key_sts_vld,
    output wire                    key_sts_err,
    output wire [             2:0] key_sts_tag,
    output wire                    key_rrc_gnt,
    output wire                    key_rrc_vld,
    output wire                    key_rrc_err,
    output wire [    SESSIONS-1:0] key_ready,
    output wire                    key_evt_done,
    output wire                    key_evt_err,
    output wire [           127:0] key_stat,
    output wire [           127:0] sts_stat
);

  wire [  2:0] sts_key_sess;
  wire [127:0] key_sts_blk;
  wire [127:0] key_rrc_dout;
  wire         key_zeroizing;
  wire         sts_coef_vld;
  wire         sts_tx_primed;
  wire         sts_tx_key_err;
  wire [126:0] sts_coef;
  wire         sts_chk_done;
  wire         sts_fail;
  wire [ 15:0] sts_fp_delta;

  npl_sts #(
      .STS_PULSES(CIR_TAPS / 8)
  ) u_sts (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .cfg          (cfg_sts),
      .cfg_frm      (cfg_frm),
      .hif_sts_map  (hif_sts_map),
      .hif_cmd      (hif_cmd),
      .rrc_sts_arm  (rrc_sts_arm),
      .rrc_sts_tx   (rrc_sts_tx),
      .rrc_sts_sess (rrc_sts_sess),
      .rrc_sts_ctr  (rrc_sts_ctr),
      .rrc_abort    (rrc_abort),
      .sfd_phase    (3'd0),
      .tx_sts_rd    (tx_sts_rd),
      .acq_coef_take(1'b0),
      .key_sts_gnt  (key_sts_gnt),
      .key_sts_vld  (key_sts_vld),
      .key_sts_blk  (key_sts_blk),
      .key_sts_tag  (key_sts_tag),
      .key_sts_err  (key_sts_err),
      .fp_done      (1'b0),
      .fp_bank      (1'b0),
      .fp_tap       (10'd0),
      .fp_frac      (7'd0),
      .fp_fp_pow    (16'd0),
      .fp_ref_pow   (16'd0),
      .fp_sts_time  (18'd0),
      .fp_sts_pow   (16'd0),
      .fp_sts_peak  (16'd0),
      .fp_present   (1'b0),
      .fp_sts_weak  (1'b0),
      .sts_tx_rdy   (sts_tx_rdy),
      .sts_tx_pol   (sts_tx_pol),
      .sts_tx_primed (sts_tx_primed),
      .sts_tx_key_err(sts_tx_key_err),
      .sts_coef_vld (sts_coef_vld),
      .sts_coef     (sts_coef),
      .sts_key_req  (sts_key_req),
      .sts_key_sess (sts_key_sess),
      .sts_key_ctr  (sts_key_ctr),
      .sts_key_tag  (sts_key_tag),
      .sts_chk_done (sts_chk_done),
      .sts_fail     (sts_fail),
      .sts_fp_delta (sts_fp_delta),
      .sts_stat     (sts_stat)
  );

  npl_key #(
      .SESSIONS(SESSIONS)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .cfg          (cfg_key),
      .hif_sess_cfg (hif_sess_cfg),
      .hif_cmd      (hif_cmd),
      .hif_key_wr   (hif_key_wr),
      .hif_key_widx (hif_key_widx),
      .hif_key_wdata(hif_key_wdata),
      .rrc_abort    (rrc_abort),
      .rrc_blk_bound(rrc_blk_bound),
      .sts_key_req  (sts_key_req),
      .sts_key_sess (sts_key_sess),
      .sts_key_ctr  (sts_key_ctr),
      .sts_key_tag  (sts_key_tag),
      .rrc_key_req  (rrc_key_req),
      .rrc_key_sess (rrc_key_sess),
      .rrc_key_kind (rrc_key_kind),
      .rrc_key_din  (rrc_key_din),
      .key_sts_gnt  (key_sts_gnt),
      .key_sts_vld  (key_sts_vld),
      .key_sts_blk  (key_sts_blk),
      .key_sts_tag  (key_sts_tag),
      .key_sts_err  (key_sts_err),
      .key_rrc_gnt  (key_rrc_gnt),
      .key_rrc_vld  (key_rrc_vld),
      .key_rrc_dout (key_rrc_dout),
      .key_rrc_err  (key_rrc_err),
      .key_ready    (key_ready),
      .key_zeroizing(key_zeroizing),
      .key_evt_done (key_evt_done),
      .key_evt_err  (key_evt_err),
      .key_stat     (key_stat)
  );

endmodule
