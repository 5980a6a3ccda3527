module npl_top #(
    parameter SESSIONS  = 8,
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [ADC_WIDTH*8-1:0]            adc_i,
    input  wire [ADC_WIDTH*8-1:0]            adc_q,
    output wire                              rx_en,
    output wire [5:0]                        rx_gain,
    output wire [15:0]                       tx_chip,
    output wire                              tx_active,
    output wire [7:0]                        xtal_trim,
    input  wire                              psel,
    input  wire                              penable,
    input  wire                              pwrite,
    input  wire [15:0]                       paddr,
    input  wire [31:0]                       pwdata,
    output wire [31:0]                       prdata,
    output wire                              pready,
    output wire                              pslverr,
    output wire                              irq
);

`include "npl_defs.vh"
`include "npl_regs.vh"

  localparam STS_PULSES = CIR_TAPS / 8;

  // reset
  wire                                       rst_sync_n;

  // host interface
  wire                                       hif_srst;
  wire [NPL_CMD_W-1:0]                       hif_cmd;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_fe;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_trk;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_acq;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_cir;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_sfd;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_fp;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_sts;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_pay;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_tx;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_rrc;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_key;
  wire [NPL_CFG_BITS-1:0]                    hif_cfg_frm;
  wire [SESSIONS*NPL_SESS_BITS-1:0]          hif_sess_cfg;
  wire [NPL_CODE_MAX*NPL_TERN_W-1:0]         hif_code_tbl;
  wire [NPL_SFD_MAX*NPL_TERN_W-1:0]          hif_sfd_tbl;
  wire [NPL_STS_MAP_N*NPL_STS_MAP_W-1:0]     hif_sts_map;
  wire [31:0]                                hif_txbuf_rdata;
  wire                                       hif_key_wr;
  wire [1:0]                                 hif_key_widx;
  wire [31:0]                                hif_key_wdata;
  wire                                       hif_cir_rd;
  wire                                       hif_cir_bank;
  wire [NPL_TAP_W-1:0]                       hif_cir_tap;
  wire [NPL_FIFO_LEVEL_W:0]                  hif_fifo_free;

  // front end
  wire                                       fe_vld;
  wire [NPL_LANES*NPL_FE_W-1:0]              fe_i;
  wire [NPL_LANES*NPL_FE_W-1:0]              fe_q;
  wire                                       fe_clip_evt;
  wire [NPL_STS_BITS-1:0]                    fe_stat;

  // tracker
  wire                                       trk_vld;
  wire [NPL_LANES*NPL_TRK_W-1:0]             trk_i;
  wire [NPL_LANES*NPL_TRK_W-1:0]             trk_q;
  wire [NPL_TAP_W-1:0]                       trk_tap;
  wire                                       trk_slip;
  wire                                       trk_slip_dir;
  wire [41:0]                                trk_drift_rate;
  wire [6:0]                                 trk_fill;
  wire [NPL_TAP_W-1:0]                       trk_peak_tap;
  wire                                       trk_lock;
  wire                                       trk_ppm_vld;
  wire [NPL_PPM_W-1:0]                       trk_ppm;
  wire                                       trk_ppm_full;
  wire [NPL_PPM_SRC_W-1:0]                   trk_ppm_src;
  wire [NPL_STS_BITS-1:0]                    trk_stat;

  // acquisition and matched filter
  wire                                       acq_mf_vld;
  wire [NPL_LANES*NPL_MF_W-1:0]              acq_mf_i;
  wire [NPL_LANES*NPL_MF_W-1:0]              acq_mf_q;
  wire [NPL_TAP_W-1:0]                       acq_mf_tap;
  wire [2*NPL_LANES*NPL_MF_W-1:0]            acq_seg_i;
  wire [2*NPL_LANES*NPL_MF_W-1:0]            acq_seg_q;
  wire                                       acq_det;
  wire                                       acq_det_strong;
  wire [NPL_TAP_W-1:0]                       acq_det_tap;
  wire [NPL_BIN_W-1:0]                       acq_det_bin;
  wire [NPL_D_W-1:0]                         acq_det_diff_i;
  wire [NPL_D_W-1:0]                         acq_det_diff_q;
  wire [4*NPL_MF_W-1:0]                      acq_det_qsum_i;
  wire [4*NPL_MF_W-1:0]                      acq_det_qsum_q;
  wire                                       acq_coef_take;
  wire [NPL_STS_BITS-1:0]                    acq_stat;

  // cir accumulator
  wire                                       cir_d_vld;
  wire [NPL_LANES*NPL_D_W-1:0]               cir_d_i;
  wire [NPL_LANES*NPL_D_W-1:0]               cir_d_q;
  wire [NPL_TAP_W-1:0]                       cir_d_tap;
  wire                                       cir_fp_rvld;
  wire [NPL_LANES*2*NPL_CIR_W-1:0]           cir_fp_rdata;
  wire                                       cir_hif_rvld;
  wire [31:0]                                cir_hif_rdata;
  wire [1:0]                                 cir_busy;
  wire [NPL_EXP_W-1:0]                       cir_exp_pre;
  wire [NPL_EXP_W-1:0]                       cir_exp_sts;
  wire [NPL_STS_BITS-1:0]                    cir_stat;

  // sfd, timeline and time base
  wire [NPL_TS_W-1:0]                        sfd_systime;
  wire [NPL_PH_W-1:0]                        sfd_phase;
  wire [NPL_MF_MODE_W-1:0]                   sfd_mf_mode;
  wire                                       sfd_frame_active;
  wire                                       sfd_commit_vld;
  wire                                       sfd_commit;
  wire                                       sfd_zk_vld;
  wire [NPL_ZK_W-1:0]                        sfd_zk_i;
  wire [NPL_ZK_W-1:0]                        sfd_zk_q;
  wire                                       sfd_zk_commit;
  wire [NPL_ZK_W-1:0]                        sfd_zk_diff_i;
  wire [NPL_ZK_W-1:0]                        sfd_zk_diff_q;
  wire [NPL_ZK_W-1:0]                        sfd_zk_noise_i;
  wire [NPL_ZK_W-1:0]                        sfd_zk_noise_q;
  wire                                       sfd_zk_split;
  wire                                       sfd_sfd_det;
  wire                                       sfd_fp_start;
  wire                                       sfd_fp_bank;
  wire                                       sfd_data_sym;
  wire                                       sfd_rx_end;
  wire [NPL_STAT_W-1:0]                      sfd_rx_status;
  wire                                       sfd_ts_vld;
  wire                                       sfd_ts_joint;
  wire                                       sfd_end_wait;
  wire [NPL_TS_W-1:0]                        sfd_ts;
  wire [NPL_STS_BITS-1:0]                    sfd_stat;

  // first path
  wire                                       fp_cir_rd;
  wire                                       fp_cir_bank;
  wire [NPL_TAP_W-4:0]                       fp_cir_row;
  wire                                       fp_busy;
  wire                                       fp_done;
  wire                                       fp_bank;
  wire [NPL_TAP_W-1:0]                       fp_tap;
  wire [NPL_FRAC_W-1:0]                      fp_frac;
  wire [NPL_TAP_W-1:0]                       fp_peak_tap;
  wire [NPL_POW_W-1:0]                       fp_fp_pow;
  wire [NPL_POW_W-1:0]                       fp_peak_pow;
  wire [NPL_POW_W-1:0]                       fp_noise;
  wire                                       fp_mpath;
  wire                                       fp_nlos;
  wire                                       fp_rake_vld;
  wire [4:0]                                 fp_rake_n;
  wire [NPL_RAKE_N*NPL_TAP_W-1:0]            fp_rake_tap;
  wire [NPL_RAKE_N*NPL_RAKE_W-1:0]           fp_rake_wi;
  wire [NPL_RAKE_N*NPL_RAKE_W-1:0]           fp_rake_wq;
  wire [NPL_TAP_W+NPL_TICK_CHIP_LOG2:0]      fp_sts_time;
  wire [NPL_POW_W-1:0]                       fp_sts_pow;
  wire [NPL_POW_W-1:0]                       fp_sts_peak;
  wire                                       fp_present;
  wire                                       fp_sts_weak;
  wire [NPL_POW_W-1:0]                       fp_ref_pow;
  wire                                       fp_joint;
  wire [NPL_STS_BITS-1:0]                    fp_stat;

  // sts unit
  wire                                       sts_tx_rdy;
  wire                                       sts_tx_pol;
  wire                                       sts_tx_primed;
  wire                                       sts_tx_key_err;
  wire                                       sts_coef_vld;
  wire [NPL_STS_PULSES_MAX-1:0]              sts_coef;
  wire                                       sts_key_req;
  wire [NPL_SESS_W-1:0]                      sts_key_sess;
  wire [NPL_CTR_W-1:0]                       sts_key_ctr;
  wire [NPL_TAG_W-1:0]                       sts_key_tag;
  wire                                       sts_chk_done;
  wire                                       sts_fail;
  wire [NPL_STS_CHK_W-1:0]                   sts_chk_res;
  wire [15:0]                                sts_fp_delta;
  wire [NPL_STS_BITS-1:0]                    sts_stat;

  // payload codec
  wire [4:0]                                 pay_txbuf_addr;
  wire                                       pay_tx_rdy;
  wire                                       pay_tx_bit;
  wire                                       pay_tx_last;
  wire                                       pay_rx_phr_vld;
  wire [NPL_PHR_W-1:0]                       pay_rx_phr;
  wire                                       pay_rx_phr_ok;
  wire                                       pay_rx_done;
  wire                                       pay_rx_crc_ok;
  wire [6:0]                                 pay_rx_len;
  wire [31:0]                                pay_rx_rdata;
  wire [NPL_STS_BITS-1:0]                    pay_stat;

  // transmitter
  wire                                       tx_sts_rd;
  wire                                       tx_pay_start;
  wire                                       tx_pay_rd;
  wire                                       tx_busy;
  wire                                       tx_done;
  wire                                       tx_late;
  wire [NPL_TS_W-1:0]                        tx_ts;
  wire [NPL_STAT_W-1:0]                      tx_status;
  wire [NPL_STS_BITS-1:0]                    tx_stat;

  // round controller
  wire                                       rrc_rx_on;
  wire                                       rrc_tx_arm;
  wire                                       rrc_tx_immediate;
  wire [NPL_TS_W-1:0]                        rrc_tx_time;
  wire                                       rrc_rx_arm;
  wire                                       rrc_rx_stop;
  wire                                       rrc_abort;
  wire                                       rrc_sts_arm;
  wire                                       rrc_sts_tx;
  wire [NPL_SESS_W-1:0]                      rrc_sts_sess;
  wire [NPL_CTR_W-1:0]                       rrc_sts_ctr;
  wire [SESSIONS-1:0]                        rrc_blk_bound;
  wire [31:0]                                rrc_blk_index;
  wire                                       rrc_blk_host;
  wire                                       rrc_msg_sel;
  wire [6:0]                                 rrc_msg_len;
  wire [31:0]                                rrc_msg_rdata;
  wire                                       rrc_key_req;
  wire [NPL_SESS_W-1:0]                      rrc_key_sess;
  wire [NPL_KIND_W-1:0]                      rrc_key_kind;
  wire [NPL_AES_W-1:0]                       rrc_key_din;
  wire                                       rrc_fifo_rsv;
  wire [7:0]                                 rrc_fifo_rsv_words;
  wire                                       rrc_fifo_rel;
  wire [7:0]                                 rrc_fifo_rel_words;
  wire                                       rrc_rec_push;
  wire [31:0]                                rrc_rec_data;
  wire                                       rrc_overrun;
  wire                                       rrc_busy;
  wire                                       rrc_sess_run;
  wire [SESSIONS-1:0]                        rrc_sess_active;
  wire [4:0]                                 rrc_pay_raddr;
  wire                                       rrc_evt_tx_done;
  wire                                       rrc_evt_rx_done;
  wire                                       rrc_trim_take;
  wire                                       rrc_trim_hold;
  wire [NPL_STS_BITS-1:0]                    rrc_stat;

  // key unit
  wire                                       key_sts_gnt;
  wire                                       key_sts_vld;
  wire [NPL_AES_W-1:0]                       key_sts_blk;
  wire [NPL_TAG_W-1:0]                       key_sts_tag;
  wire                                       key_sts_err;
  wire                                       key_rrc_gnt;
  wire                                       key_rrc_vld;
  wire [NPL_AES_W-1:0]                       key_rrc_dout;
  wire                                       key_rrc_err;
  wire [SESSIONS-1:0]                        key_ready;
  wire [SESSIONS*32-1:0]                     key_act_block;
  wire                                       key_zeroizing;
  wire                                       key_evt_done;
  wire                                       key_evt_err;
  wire [NPL_STS_BITS-1:0]                    key_stat;

  npl_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_out (rst_sync_n)
  );

  npl_fe #(
      .ADC_WIDTH(ADC_WIDTH)
  ) u_fe (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .srst             (hif_srst),
      .cfg              (hif_cfg_fe),
      .adc_i            (adc_i),
      .adc_q            (adc_q),
      .rrc_rx_on        (rrc_rx_on),
      .sfd_frame_active (sfd_frame_active),
      .fe_vld           (fe_vld),
      .fe_i             (fe_i),
      .fe_q             (fe_q),
      .fe_gain          (rx_gain),
      .fe_clip_evt      (fe_clip_evt),
      .fe_stat          (fe_stat)
  );

  npl_trk #(
      .CIR_TAPS(CIR_TAPS)
  ) u_trk (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .srst           (hif_srst),
      .cfg            (hif_cfg_trk),
      .cfg_frm        (hif_cfg_frm),
      .hif_cmd        (hif_cmd),
      .rrc_trim_hold  (rrc_trim_hold),
      .rrc_trim_take  (rrc_trim_take),
      .fe_vld         (fe_vld),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .sfd_phase      (sfd_phase),
      .acq_det        (acq_det),
      .acq_det_strong (acq_det_strong),
      .acq_det_tap    (acq_det_tap),
      .acq_det_bin    (acq_det_bin),
      .acq_det_diff_i (acq_det_diff_i),
      .acq_det_diff_q (acq_det_diff_q),
      .acq_det_qsum_i (acq_det_qsum_i),
      .acq_det_qsum_q (acq_det_qsum_q),
      .sfd_zk_vld     (sfd_zk_vld),
      .sfd_zk_i       (sfd_zk_i),
      .sfd_zk_q       (sfd_zk_q),
      .sfd_zk_commit  (sfd_zk_commit),
      .sfd_zk_diff_i  (sfd_zk_diff_i),
      .sfd_zk_diff_q  (sfd_zk_diff_q),
      .sfd_zk_noise_i (sfd_zk_noise_i),
      .sfd_zk_noise_q (sfd_zk_noise_q),
      .sfd_zk_split   (sfd_zk_split),
      .sfd_sfd_det    (sfd_sfd_det),
      .trk_vld        (trk_vld),
      .trk_i          (trk_i),
      .trk_q          (trk_q),
      .trk_tap        (trk_tap),
      .trk_slip       (trk_slip),
      .trk_slip_dir   (trk_slip_dir),
      .trk_drift_rate (trk_drift_rate),
      .trk_fill       (trk_fill),
      .trk_peak_tap   (trk_peak_tap),
      .trk_lock       (trk_lock),
      .trk_ppm_vld    (trk_ppm_vld),
      .trk_ppm        (trk_ppm),
      .trk_ppm_full   (trk_ppm_full),
      .trk_ppm_src    (trk_ppm_src),
      .trk_trim       (xtal_trim),
      .trk_stat       (trk_stat)
  );

  npl_acq #(
      .CIR_TAPS(CIR_TAPS)
  ) u_acq (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .srst           (hif_srst),
      .cfg            (hif_cfg_acq),
      .cfg_frm        (hif_cfg_frm),
      .hif_code_tbl   (hif_code_tbl),
      .trk_vld        (trk_vld),
      .trk_i          (trk_i),
      .trk_q          (trk_q),
      .trk_tap        (trk_tap),
      .sfd_phase      (sfd_phase),
      .sfd_mf_mode    (sfd_mf_mode),
      .sts_coef_vld   (sts_coef_vld),
      .sts_coef       (sts_coef),
      .cir_d_vld      (cir_d_vld),
      .cir_d_i        (cir_d_i),
      .cir_d_q        (cir_d_q),
      .cir_d_tap      (cir_d_tap),
      .acq_mf_vld     (acq_mf_vld),
      .acq_mf_i       (acq_mf_i),
      .acq_mf_q       (acq_mf_q),
      .acq_mf_tap     (acq_mf_tap),
      .acq_seg_i      (acq_seg_i),
      .acq_seg_q      (acq_seg_q),
      .acq_det        (acq_det),
      .acq_det_strong (acq_det_strong),
      .acq_det_tap    (acq_det_tap),
      .acq_det_bin    (acq_det_bin),
      .acq_det_diff_i (acq_det_diff_i),
      .acq_det_diff_q (acq_det_diff_q),
      .acq_det_qsum_i (acq_det_qsum_i),
      .acq_det_qsum_q (acq_det_qsum_q),
      .acq_coef_take  (acq_coef_take),
      .acq_stat       (acq_stat)
  );

  npl_cir #(
      .CIR_TAPS(CIR_TAPS)
  ) u_cir (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .srst           (hif_srst),
      .cfg            (hif_cfg_cir),
      .cfg_frm        (hif_cfg_frm),
      .sfd_phase      (sfd_phase),
      .acq_mf_vld     (acq_mf_vld),
      .acq_mf_i       (acq_mf_i),
      .acq_mf_q       (acq_mf_q),
      .acq_mf_tap     (acq_mf_tap),
      .acq_seg_i      (acq_seg_i),
      .acq_seg_q      (acq_seg_q),
      .sfd_commit_vld (sfd_commit_vld),
      .sfd_commit     (sfd_commit),
      .fp_cir_rd      (fp_cir_rd),
      .fp_cir_bank    (fp_cir_bank),
      .fp_cir_row     (fp_cir_row),
      .fp_busy        (fp_busy),
      .hif_cir_rd     (hif_cir_rd),
      .hif_cir_bank   (hif_cir_bank),
      .hif_cir_tap    (hif_cir_tap),
      .cir_d_vld      (cir_d_vld),
      .cir_d_i        (cir_d_i),
      .cir_d_q        (cir_d_q),
      .cir_d_tap      (cir_d_tap),
      .cir_fp_rvld    (cir_fp_rvld),
      .cir_fp_rdata   (cir_fp_rdata),
      .cir_hif_rvld   (cir_hif_rvld),
      .cir_hif_rdata  (cir_hif_rdata),
      .cir_busy       (cir_busy),
      .cir_exp_pre    (cir_exp_pre),
      .cir_exp_sts    (cir_exp_sts),
      .cir_stat       (cir_stat)
  );

  npl_sfd #(
      .CIR_TAPS(CIR_TAPS)
  ) u_sfd (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .srst             (hif_srst),
      .cfg              (hif_cfg_sfd),
      .cfg_frm          (hif_cfg_frm),
      .hif_sfd_tbl      (hif_sfd_tbl),
      .rrc_rx_arm       (rrc_rx_arm),
      .rrc_rx_stop      (rrc_rx_stop),
      .rrc_abort        (rrc_abort),
      .acq_mf_vld       (acq_mf_vld),
      .acq_mf_i         (acq_mf_i),
      .acq_mf_q         (acq_mf_q),
      .acq_mf_tap       (acq_mf_tap),
      .acq_det          (acq_det),
      .trk_lock         (trk_lock),
      .trk_slip         (trk_slip),
      .trk_slip_dir     (trk_slip_dir),
      .trk_fill         (trk_fill),
      .trk_peak_tap     (trk_peak_tap),
      .trk_ppm_vld      (trk_ppm_vld),
      .trk_ppm          (trk_ppm),
      .fp_done          (fp_done),
      .fp_bank          (fp_bank),
      .fp_tap           (fp_tap),
      .fp_frac          (fp_frac),
      .fp_joint         (fp_joint),
      .sts_chk_done     (sts_chk_done),
      .pay_rx_phr_vld   (pay_rx_phr_vld),
      .pay_rx_phr_ok    (pay_rx_phr_ok),
      .pay_rx_len       (pay_rx_len),
      .pay_rx_done      (pay_rx_done),
      .sfd_systime      (sfd_systime),
      .sfd_phase        (sfd_phase),
      .sfd_mf_mode      (sfd_mf_mode),
      .sfd_frame_active (sfd_frame_active),
      .sfd_commit_vld   (sfd_commit_vld),
      .sfd_commit       (sfd_commit),
      .sfd_zk_vld       (sfd_zk_vld),
      .sfd_zk_i         (sfd_zk_i),
      .sfd_zk_q         (sfd_zk_q),
      .sfd_zk_commit    (sfd_zk_commit),
      .sfd_zk_diff_i    (sfd_zk_diff_i),
      .sfd_zk_diff_q    (sfd_zk_diff_q),
      .sfd_zk_noise_i   (sfd_zk_noise_i),
      .sfd_zk_noise_q   (sfd_zk_noise_q),
      .sfd_zk_split     (sfd_zk_split),
      .sfd_sfd_det      (sfd_sfd_det),
      .sfd_fp_start     (sfd_fp_start),
      .sfd_fp_bank      (sfd_fp_bank),
      .sfd_data_sym     (sfd_data_sym),
      .sfd_rx_end       (sfd_rx_end),
      .sfd_rx_status    (sfd_rx_status),
      .sfd_end_wait     (sfd_end_wait),
      .sfd_ts_vld       (sfd_ts_vld),
      .sfd_ts           (sfd_ts),
      .sfd_ts_joint     (sfd_ts_joint),
      .sfd_stat         (sfd_stat)
  );

  npl_fp #(
      .CIR_TAPS(CIR_TAPS)
  ) u_fp (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .srst         (hif_srst),
      .rrc_abort    (rrc_abort),
      .cfg          (hif_cfg_fp),
      .sfd_fp_start (sfd_fp_start),
      .sfd_fp_bank  (sfd_fp_bank),
      .cir_fp_rvld  (cir_fp_rvld),
      .cir_fp_rdata (cir_fp_rdata),
      .cir_exp_pre  (cir_exp_pre),
      .cir_exp_sts  (cir_exp_sts),
      .fp_cir_rd    (fp_cir_rd),
      .fp_cir_bank  (fp_cir_bank),
      .fp_cir_row   (fp_cir_row),
      .fp_busy      (fp_busy),
      .fp_done      (fp_done),
      .fp_bank      (fp_bank),
      .fp_tap       (fp_tap),
      .fp_frac      (fp_frac),
      .fp_peak_tap  (fp_peak_tap),
      .fp_fp_pow    (fp_fp_pow),
      .fp_peak_pow  (fp_peak_pow),
      .fp_noise     (fp_noise),
      .fp_mpath     (fp_mpath),
      .fp_nlos      (fp_nlos),
      .fp_rake_vld  (fp_rake_vld),
      .fp_rake_n    (fp_rake_n),
      .fp_rake_tap  (fp_rake_tap),
      .fp_rake_wi   (fp_rake_wi),
      .fp_rake_wq   (fp_rake_wq),
      .fp_sts_time  (fp_sts_time),
      .fp_sts_pow   (fp_sts_pow),
      .fp_sts_peak  (fp_sts_peak),
      .fp_present   (fp_present),
      .fp_sts_weak  (fp_sts_weak),
      .fp_ref_pow   (fp_ref_pow),
      .fp_joint     (fp_joint),
      .fp_stat      (fp_stat)
  );

  npl_sts #(
      .STS_PULSES(STS_PULSES)
  ) u_sts (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .srst          (hif_srst),
      .cfg           (hif_cfg_sts),
      .cfg_frm       (hif_cfg_frm),
      .hif_sts_map   (hif_sts_map),
      .hif_cmd       (hif_cmd),
      .rrc_sts_arm   (rrc_sts_arm),
      .rrc_sts_tx    (rrc_sts_tx),
      .rrc_sts_sess  (rrc_sts_sess),
      .rrc_sts_ctr   (rrc_sts_ctr),
      .rrc_abort     (rrc_abort),
      .sfd_phase     (sfd_phase),
      .tx_sts_rd     (tx_sts_rd),
      .acq_coef_take (acq_coef_take),
      .key_sts_gnt   (key_sts_gnt),
      .key_sts_vld   (key_sts_vld),
      .key_sts_blk   (key_sts_blk),
      .key_sts_tag   (key_sts_tag),
      .key_sts_err   (key_sts_err),
      .fp_done       (fp_done),
      .fp_bank       (fp_bank),
      .fp_tap        (fp_tap),
      .fp_frac       (fp_frac),
      .fp_fp_pow     (fp_fp_pow),
      .fp_ref_pow    (fp_ref_pow),
      .fp_sts_time   (fp_sts_time),
      .fp_sts_pow    (fp_sts_pow),
      .fp_sts_peak   (fp_sts_peak),
      .fp_present    (fp_present),
      .fp_sts_weak   (fp_sts_weak),
      .fp_joint      (fp_joint),
      .sts_tx_rdy    (sts_tx_rdy),
      .sts_tx_pol    (sts_tx_pol),
      .sts_tx_primed (sts_tx_primed),
      .sts_tx_key_err(sts_tx_key_err),
      .sts_coef_vld  (sts_coef_vld),
      .sts_coef      (sts_coef),
      .sts_key_req   (sts_key_req),
      .sts_key_sess  (sts_key_sess),
      .sts_key_ctr   (sts_key_ctr),
      .sts_key_tag   (sts_key_tag),
      .sts_chk_done  (sts_chk_done),
      .sts_fail      (sts_fail),
      .sts_chk_res   (sts_chk_res),
      .sts_fp_delta  (sts_fp_delta),
      .sts_stat      (sts_stat)
  );

  npl_pay u_pay (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .srst            (hif_srst),
      .cfg             (hif_cfg_pay),
      .rrc_abort       (rrc_abort),
      .tx_pay_start    (tx_pay_start),
      .tx_pay_rd       (tx_pay_rd),
      .hif_txbuf_rdata (hif_txbuf_rdata),
      .rrc_msg_sel     (rrc_msg_sel),
      .rrc_msg_len     (rrc_msg_len),
      .rrc_msg_rdata   (rrc_msg_rdata),
      .sfd_phase       (sfd_phase),
      .sfd_data_sym    (sfd_data_sym),
      .sfd_commit_vld  (sfd_commit_vld),
      .sfd_commit      (sfd_commit),
      .trk_slip        (trk_slip),
      .trk_slip_dir    (trk_slip_dir),
      .trk_drift_rate  (trk_drift_rate),
      .acq_mf_vld      (acq_mf_vld),
      .acq_mf_i        (acq_mf_i),
      .acq_mf_q        (acq_mf_q),
      .acq_mf_tap      (acq_mf_tap),
      .fp_rake_vld     (fp_rake_vld),
      .fp_rake_n       (fp_rake_n),
      .fp_rake_tap     (fp_rake_tap),
      .fp_rake_wi      (fp_rake_wi),
      .fp_rake_wq      (fp_rake_wq),
      .rrc_pay_raddr   (rrc_pay_raddr),
      .pay_txbuf_addr  (pay_txbuf_addr),
      .pay_tx_rdy      (pay_tx_rdy),
      .pay_tx_bit      (pay_tx_bit),
      .pay_tx_last     (pay_tx_last),
      .pay_rx_phr_vld  (pay_rx_phr_vld),
      .pay_rx_phr      (pay_rx_phr),
      .pay_rx_phr_ok   (pay_rx_phr_ok),
      .pay_rx_done     (pay_rx_done),
      .pay_rx_crc_ok   (pay_rx_crc_ok),
      .pay_rx_len      (pay_rx_len),
      .pay_rx_rdata    (pay_rx_rdata),
      .pay_stat        (pay_stat)
  );

  npl_tx #(
      .STS_PULSES(STS_PULSES)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .srst             (hif_srst),
      .cfg              (hif_cfg_tx),
      .cfg_frm          (hif_cfg_frm),
      .hif_code_tbl     (hif_code_tbl),
      .hif_sfd_tbl      (hif_sfd_tbl),
      .sfd_systime      (sfd_systime),
      .rrc_tx_arm       (rrc_tx_arm),
      .rrc_tx_immediate (rrc_tx_immediate),
      .rrc_tx_time      (rrc_tx_time),
      .rrc_abort        (rrc_abort),
      .sts_tx_rdy       (sts_tx_rdy),
      .sts_tx_pol       (sts_tx_pol),
      .sts_tx_primed    (sts_tx_primed),
      .sts_tx_key_err   (sts_tx_key_err),
      .pay_tx_rdy       (pay_tx_rdy),
      .pay_tx_bit       (pay_tx_bit),
      .pay_tx_last      (pay_tx_last),
      .tx_sts_rd        (tx_sts_rd),
      .tx_pay_start     (tx_pay_start),
      .tx_pay_rd        (tx_pay_rd),
      .tx_chip          (tx_chip),
      .tx_active        (tx_active),
      .tx_busy          (tx_busy),
      .tx_done          (tx_done),
      .tx_late          (tx_late),
      .tx_ts            (tx_ts),
      .tx_status        (tx_status),
      .tx_stat          (tx_stat)
  );

  npl_rrc #(
      .SESSIONS(SESSIONS),
      .CIR_TAPS(CIR_TAPS)
  ) u_rrc (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .srst               (hif_srst),
      .cfg                (hif_cfg_rrc),
      .hif_cfg_frm        (hif_cfg_frm),
      .hif_cfg_tx         (hif_cfg_tx),
      .hif_sess_cfg       (hif_sess_cfg),
      .hif_sfd_tbl        (hif_sfd_tbl),
      .hif_cmd            (hif_cmd),
      .hif_fifo_free      (hif_fifo_free),
      .sfd_systime        (sfd_systime),
      .sfd_phase          (sfd_phase),
      .sfd_rx_end         (sfd_rx_end),
      .sfd_rx_status      (sfd_rx_status),
      .sfd_end_wait       (sfd_end_wait),
      .sfd_ts_vld         (sfd_ts_vld),
      .sfd_ts             (sfd_ts),
      .sfd_ts_joint       (sfd_ts_joint),
      .trk_ppm_vld        (trk_ppm_vld),
      .trk_ppm            (trk_ppm),
      .trk_ppm_full       (trk_ppm_full),
      .trk_ppm_src        (trk_ppm_src),
      .fp_done            (fp_done),
      .fp_bank            (fp_bank),
      .fp_tap             (fp_tap),
      .fp_frac            (fp_frac),
      .fp_peak_tap        (fp_peak_tap),
      .fp_fp_pow          (fp_fp_pow),
      .fp_peak_pow        (fp_peak_pow),
      .fp_noise           (fp_noise),
      .fp_mpath           (fp_mpath),
      .fp_nlos            (fp_nlos),
      .fp_joint           (fp_joint),
      .sts_chk_done       (sts_chk_done),
      .sts_fail           (sts_fail),
      .sts_chk_res        (sts_chk_res),
      .sts_fp_delta       (sts_fp_delta),
      .pay_rx_phr_vld     (pay_rx_phr_vld),
      .pay_rx_phr         (pay_rx_phr),
      .pay_rx_phr_ok      (pay_rx_phr_ok),
      .pay_rx_done        (pay_rx_done),
      .pay_rx_crc_ok      (pay_rx_crc_ok),
      .pay_rx_len         (pay_rx_len),
      .pay_rx_rdata       (pay_rx_rdata),
      .fe_clip_evt        (fe_clip_evt),
      .tx_busy            (tx_busy),
      .tx_done            (tx_done),
      .tx_late            (tx_late),
      .tx_status          (tx_status),
      .tx_ts              (tx_ts),
      .key_ready          (key_ready),
      .sts_key_err        (sts_tx_key_err),
      .key_act_block      (key_act_block),
      .key_rrc_gnt        (key_rrc_gnt),
      .key_rrc_vld        (key_rrc_vld),
      .key_rrc_dout       (key_rrc_dout),
      .key_rrc_err        (key_rrc_err),
      .pay_txbuf_addr     (pay_txbuf_addr),
      .rrc_rx_on          (rrc_rx_on),
      .rrc_tx_arm         (rrc_tx_arm),
      .rrc_tx_immediate   (rrc_tx_immediate),
      .rrc_tx_time        (rrc_tx_time),
      .rrc_rx_arm         (rrc_rx_arm),
      .rrc_rx_stop        (rrc_rx_stop),
      .rrc_abort          (rrc_abort),
      .rrc_sts_arm        (rrc_sts_arm),
      .rrc_sts_tx         (rrc_sts_tx),
      .rrc_sts_sess       (rrc_sts_sess),
      .rrc_sts_ctr        (rrc_sts_ctr),
      .rrc_blk_bound      (rrc_blk_bound),
      .rrc_blk_index      (rrc_blk_index),
      .rrc_blk_host       (rrc_blk_host),
      .rrc_key_req        (rrc_key_req),
      .rrc_key_sess       (rrc_key_sess),
      .rrc_key_kind       (rrc_key_kind),
      .rrc_key_din        (rrc_key_din),
      .rrc_fifo_rsv       (rrc_fifo_rsv),
      .rrc_fifo_rsv_words (rrc_fifo_rsv_words),
      .rrc_fifo_rel       (rrc_fifo_rel),
      .rrc_fifo_rel_words (rrc_fifo_rel_words),
      .rrc_rec_push       (rrc_rec_push),
      .rrc_rec_data       (rrc_rec_data),
      .rrc_overrun        (rrc_overrun),
      .rrc_busy           (rrc_busy),
      .rrc_sess_run       (rrc_sess_run),
      .rrc_sess_active    (rrc_sess_active),
      .rrc_msg_sel        (rrc_msg_sel),
      .rrc_msg_len        (rrc_msg_len),
      .rrc_msg_rdata      (rrc_msg_rdata),
      .rrc_pay_raddr      (rrc_pay_raddr),
      .rrc_evt_tx_done    (rrc_evt_tx_done),
      .rrc_evt_rx_done    (rrc_evt_rx_done),
      .rrc_trim_take      (rrc_trim_take),
      .rrc_trim_hold      (rrc_trim_hold),
      .rrc_stat           (rrc_stat)
  );

  npl_key #(
      .SESSIONS(SESSIONS)
  ) u_key (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .srst          (hif_srst),
      .cfg           (hif_cfg_key),
      .hif_sess_cfg  (hif_sess_cfg),
      .hif_cmd       (hif_cmd),
      .hif_key_wr    (hif_key_wr),
      .hif_key_widx  (hif_key_widx),
      .hif_key_wdata (hif_key_wdata),
      .rrc_abort     (rrc_abort),
      .rrc_blk_bound (rrc_blk_bound),
      .rrc_blk_index (rrc_blk_index),
      .rrc_blk_host  (rrc_blk_host),
      .sts_key_req   (sts_key_req),
      .sts_key_sess  (sts_key_sess),
      .sts_key_ctr   (sts_key_ctr),
      .sts_key_tag   (sts_key_tag),
      .rrc_key_req   (rrc_key_req),
      .rrc_key_sess  (rrc_key_sess),
      .rrc_key_kind  (rrc_key_kind),
      .rrc_key_din   (rrc_key_din),
      .key_sts_gnt   (key_sts_gnt),
      .key_sts_vld   (key_sts_vld),
      .key_sts_blk   (key_sts_blk),
      .key_sts_tag   (key_sts_tag),
      .key_sts_err   (key_sts_err),
      .key_rrc_gnt   (key_rrc_gnt),
      .key_rrc_vld   (key_rrc_vld),
      .key_rrc_dout  (key_rrc_dout),
      .key_rrc_err   (key_rrc_err),
      .key_ready     (key_ready),
      .key_act_block (key_act_block),
      .key_zeroizing (key_zeroizing),
      .key_evt_done  (key_evt_done),
      .key_evt_err   (key_evt_err),
      .key_stat      (key_stat)
  );

  npl_hif #(
      .SESSIONS (SESSIONS),
      .CIR_TAPS (CIR_TAPS),
      .ADC_WIDTH(ADC_WIDTH)
  ) u_hif (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .sfd_systime        (sfd_systime),
      .fe_stat            (fe_stat),
      .trk_stat           (trk_stat),
      .acq_stat           (acq_stat),
      .cir_stat           (cir_stat),
      .sfd_stat           (sfd_stat),
      .fp_stat            (fp_stat),
      .sts_stat           (sts_stat),
      .pay_stat           (pay_stat),
      .tx_stat            (tx_stat),
      .rrc_stat           (rrc_stat),
      .key_stat           (key_stat),
      .fe_clip_evt        (fe_clip_evt),
      .rrc_evt_tx_done    (rrc_evt_tx_done),
      .rrc_evt_rx_done    (rrc_evt_rx_done),
      .key_evt_done       (key_evt_done),
      .key_evt_err        (key_evt_err),
      .key_zeroizing      (key_zeroizing),
      .rrc_busy           (rrc_busy),
      .rrc_sess_run       (rrc_sess_run),
      .rrc_sess_active    (rrc_sess_active),
      .rrc_fifo_rsv       (rrc_fifo_rsv),
      .rrc_fifo_rsv_words (rrc_fifo_rsv_words),
      .rrc_fifo_rel       (rrc_fifo_rel),
      .rrc_fifo_rel_words (rrc_fifo_rel_words),
      .rrc_rec_push       (rrc_rec_push),
      .rrc_rec_data       (rrc_rec_data),
      .rrc_overrun        (rrc_overrun),
      .pay_txbuf_addr     (pay_txbuf_addr),
      .cir_busy           (cir_busy),
      .cir_hif_rvld       (cir_hif_rvld),
      .cir_hif_rdata      (cir_hif_rdata),
      .cir_exp_pre        (cir_exp_pre),
      .cir_exp_sts        (cir_exp_sts),
      .hif_srst           (hif_srst),
      .hif_cmd            (hif_cmd),
      .hif_cfg_fe         (hif_cfg_fe),
      .hif_cfg_trk        (hif_cfg_trk),
      .hif_cfg_acq        (hif_cfg_acq),
      .hif_cfg_cir        (hif_cfg_cir),
      .hif_cfg_sfd        (hif_cfg_sfd),
      .hif_cfg_fp         (hif_cfg_fp),
      .hif_cfg_sts        (hif_cfg_sts),
      .hif_cfg_pay        (hif_cfg_pay),
      .hif_cfg_tx         (hif_cfg_tx),
      .hif_cfg_rrc        (hif_cfg_rrc),
      .hif_cfg_key        (hif_cfg_key),
      .hif_cfg_frm        (hif_cfg_frm),
      .hif_sess_cfg       (hif_sess_cfg),
      .hif_code_tbl       (hif_code_tbl),
      .hif_sfd_tbl        (hif_sfd_tbl),
      .hif_sts_map        (hif_sts_map),
      .hif_txbuf_rdata    (hif_txbuf_rdata),
      .hif_key_wr         (hif_key_wr),
      .hif_key_widx       (hif_key_widx),
      .hif_key_wdata      (hif_key_wdata),
      .hif_cir_rd         (hif_cir_rd),
      .hif_cir_bank       (hif_cir_bank),
      .hif_cir_tap        (hif_cir_tap),
      .hif_fifo_free      (hif_fifo_free)
  );

  assign rx_en = rrc_rx_on;

endmodule
