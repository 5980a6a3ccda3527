module npl_sts (
    clk,
    rst_n,
    srst,
    cfg,
    cfg_frm,
    hif_sts_map,
    hif_cmd,
    rrc_sts_arm,
    rrc_sts_tx,
    rrc_sts_sess,
    rrc_sts_ctr,
    rrc_abort,
    sfd_phase,
    tx_sts_rd,
    acq_coef_take,
    key_sts_gnt,
    key_sts_vld,
    key_sts_blk,
    key_sts_tag,
    key_sts_err,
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
    sts_tx_rdy,
    sts_tx_pol,
    sts_tx_primed,
    sts_tx_key_err,
    sts_coef_vld,
    sts_coef,
    sts_key_req,
    sts_key_sess,
    sts_key_ctr,
    sts_key_tag,
    sts_chk_done,
    sts_fail,
    sts_chk_res,
    sts_fp_delta,
    sts_stat
);

  parameter STS_PULSES = 127;

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  // register blocks are read in part
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NPL_STS_MAP_N*NPL_STS_MAP_W-1:0] hif_sts_map;
  input wire [NPL_CMD_W-1:0] hif_cmd;
  input wire rrc_sts_arm;
  input wire rrc_sts_tx;
  input wire [NPL_SESS_W-1:0] rrc_sts_sess;
  input wire [NPL_CTR_W-1:0] rrc_sts_ctr;
  input wire rrc_abort;
  input wire [NPL_PH_W-1:0] sfd_phase;
  input wire tx_sts_rd;
  input wire acq_coef_take;
  input wire key_sts_gnt;
  input wire key_sts_vld;
  input wire [NPL_AES_W-1:0] key_sts_blk;
  input wire [NPL_TAG_W-1:0] key_sts_tag;
  input wire key_sts_err;
  input wire fp_done;
  input wire fp_bank;
  input wire [NPL_TAP_W-1:0] fp_tap;
  input wire [NPL_FRAC_W-1:0] fp_frac;
  input wire [NPL_POW_W-1:0] fp_fp_pow;
  input wire [NPL_POW_W-1:0] fp_ref_pow;
  input wire [NPL_TAP_W+NPL_TICK_CHIP_LOG2:0] fp_sts_time;
  input wire [NPL_POW_W-1:0] fp_sts_pow;
  input wire [NPL_POW_W-1:0] fp_sts_peak;
  input wire fp_present;
  input wire fp_sts_weak;
  input wire fp_joint;
  output wire sts_tx_rdy;
  output wire sts_tx_pol;
  output wire sts_tx_primed;
  output wire sts_tx_key_err;
  output wire sts_coef_vld;
  output wire [NPL_STS_PULSES_MAX-1:0] sts_coef;
  output wire sts_key_req;
  output wire [NPL_SESS_W-1:0] sts_key_sess;
  output wire [NPL_CTR_W-1:0] sts_key_ctr;
  output wire [NPL_TAG_W-1:0] sts_key_tag;
  output wire sts_chk_done;
  output wire sts_fail;
  output wire [NPL_STS_CHK_W-1:0] sts_chk_res;
  output wire [15:0] sts_fp_delta;
  output wire [NPL_STS_BITS-1:0] sts_stat;

  wire flush = srst || rrc_abort || hif_cmd[NPL_CMD_ZEROIZE];
  wire arm = rrc_sts_arm && !flush;

  wire busy;
  wire dir_tx;
  wire seq;
  wire key_error;
  wire coef_late;
  wire stale;
  wire fail_delta;
  wire fail_power;
  wire fail_presence;
  wire sts_alone;

  reg  st_key_err_q;
  reg  st_coef_late_q;
  reg  st_chk_done_q;
  reg  st_fail_q;
  reg  st_fail_delta_q;
  reg  st_fail_power_q;
  reg  st_fail_presence_q;
  reg  st_stale_q;
  reg  st_alone_q;
  reg  st_unverified_q;

  // sticky status, cleared by the next arm
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_key_err_q <= 1'b0;
      st_coef_late_q <= 1'b0;
      st_chk_done_q <= 1'b0;
      st_fail_q <= 1'b0;
      st_fail_delta_q <= 1'b0;
      st_fail_power_q <= 1'b0;
      st_fail_presence_q <= 1'b0;
      st_stale_q <= 1'b0;
      st_alone_q <= 1'b0;
      st_unverified_q <= 1'b0;
    end else begin
      if (arm) begin
        st_key_err_q <= 1'b0;
        st_coef_late_q <= 1'b0;
        st_chk_done_q <= 1'b0;
        st_fail_q <= 1'b0;
        st_fail_delta_q <= 1'b0;
        st_fail_power_q <= 1'b0;
        st_fail_presence_q <= 1'b0;
        st_stale_q <= 1'b0;
        st_alone_q <= 1'b0;
        st_unverified_q <= 1'b0;
      end
      if (key_error && !arm) st_key_err_q <= 1'b1;
      if (coef_late) st_coef_late_q <= 1'b1;
      if (stale) st_stale_q <= 1'b1;
      if (sts_alone) st_alone_q <= 1'b1;
      if (sts_chk_done) begin
        st_chk_done_q <= 1'b1;
        st_fail_q <= sts_fail;
        st_fail_delta_q <= fail_delta;
        st_fail_power_q <= fail_power;
        st_fail_presence_q <= fail_presence;
        st_unverified_q <= sts_chk_res == NPL_STS_CHK_UNVERIFIED;
      end
    end
  end

  assign sts_tx_key_err = st_key_err_q;

  assign sts_stat = {
    32'd0,
    sts_key_ctr,
    16'd0,
    sts_fp_delta,
    19'd0,
    st_unverified_q,
    st_fail_presence_q,
    st_alone_q,
    seq,
    st_stale_q,
    st_fail_power_q,
    st_fail_delta_q,
    st_fail_q,
    st_chk_done_q,
    st_coef_late_q,
    st_key_err_q,
    dir_tx,
    busy
  };

  npl_sts_gen #(
      .STS_PULSES(STS_PULSES)
  ) u_gen (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .arm          (arm),
      .arm_tx       (rrc_sts_tx),
      .arm_sess     (rrc_sts_sess),
      .arm_ctr      (rrc_sts_ctr),
      .n_sts        (cfg_frm[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W]),
      .sts_map      (hif_sts_map),
      .sfd_phase    (sfd_phase),
      .tx_sts_rd    (tx_sts_rd),
      .acq_coef_take(acq_coef_take),
      .key_sts_gnt  (key_sts_gnt),
      .key_sts_vld  (key_sts_vld),
      .key_sts_blk  (key_sts_blk),
      .key_sts_tag  (key_sts_tag),
      .key_sts_err  (key_sts_err),
      .sts_tx_rdy   (sts_tx_rdy),
      .sts_tx_pol   (sts_tx_pol),
      .sts_tx_primed(sts_tx_primed),
      .sts_coef_vld (sts_coef_vld),
      .sts_coef     (sts_coef),
      .sts_key_req  (sts_key_req),
      .sts_key_sess (sts_key_sess),
      .sts_key_ctr  (sts_key_ctr),
      .sts_key_tag  (sts_key_tag),
      .busy         (busy),
      .dir_tx       (dir_tx),
      .seq          (seq),
      .key_error    (key_error),
      .coef_late    (coef_late),
      .stale        (stale)
  );

  npl_sts_consist u_consist (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush || arm),
      .delta_max  (cfg[NPL_STS_DELTA_MAX_LSB+:NPL_STS_DELTA_MAX_W]),
      .ratio_log2 (cfg[NPL_STS_RATIO_LOG2_LSB+:NPL_STS_RATIO_LOG2_W]),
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
      .chk_done   (sts_chk_done),
      .chk_res    (sts_chk_res),
      .chk_fail   (sts_fail),
      .fail_delta (fail_delta),
      .fail_power (fail_power),
      .fail_presence(fail_presence),
      .fp_delta   (sts_fp_delta),
      .sts_alone  (sts_alone)
  );


endmodule
