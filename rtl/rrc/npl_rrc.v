module npl_rrc #(
    parameter SESSIONS = 8,
    parameter CIR_TAPS = 1016
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    srst,
    // the config blocks and the sfd table are read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           255:0] cfg,
    input  wire [           255:0] hif_cfg_frm,
    input  wire [           255:0] hif_cfg_tx,
    input  wire [            31:0] hif_sfd_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [SESSIONS*256-1:0] hif_sess_cfg,
    input  wire [             7:0] hif_cmd,
    input  wire [            10:0] hif_fifo_free,
    input  wire [            39:0] sfd_systime,
    input  wire [             2:0] sfd_phase,
    input  wire                    sfd_rx_end,
    input  wire [             3:0] sfd_rx_status,
    input  wire                    sfd_end_wait,
    input  wire                    sfd_ts_vld,
    input  wire [            39:0] sfd_ts,
    input  wire                    sfd_ts_joint,
    input  wire                    trk_ppm_vld,
    input  wire [            15:0] trk_ppm,
    input  wire                    trk_ppm_full,
    input  wire [             1:0] trk_ppm_src,
    input  wire                    fp_done,
    input  wire                    fp_bank,
    input  wire [             9:0] fp_tap,
    input  wire [             6:0] fp_frac,
    input  wire [             9:0] fp_peak_tap,
    input  wire [            15:0] fp_fp_pow,
    input  wire [            15:0] fp_peak_pow,
    input  wire [            15:0] fp_noise,
    input  wire                    fp_mpath,
    input  wire                    fp_nlos,
    input  wire                    fp_joint,
    input  wire                    sts_chk_done,
    input  wire                    sts_fail,
    input  wire [             1:0] sts_chk_res,
    input  wire [            15:0] sts_fp_delta,
    input  wire                    pay_rx_phr_vld,
    input  wire [            15:0] pay_rx_phr,
    input  wire                    pay_rx_phr_ok,
    input  wire                    pay_rx_done,
    input  wire                    pay_rx_crc_ok,
    input  wire [             6:0] pay_rx_len,
    input  wire [            31:0] pay_rx_rdata,
    input  wire                    fe_clip_evt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    tx_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    tx_done,
    input  wire                    tx_late,
    input  wire [             3:0] tx_status,
    input  wire [            39:0] tx_ts,
    input  wire [    SESSIONS-1:0] key_ready,
    input  wire                    sts_key_err,
    input  wire [ SESSIONS*32-1:0] key_act_block,
    input  wire                    key_rrc_gnt,
    input  wire                    key_rrc_vld,
    input  wire [           127:0] key_rrc_dout,
    input  wire                    key_rrc_err,
    input  wire [             4:0] pay_txbuf_addr,
    output wire                    rrc_rx_on,
    output wire                    rrc_tx_arm,
    output wire                    rrc_tx_immediate,
    output wire [            39:0] rrc_tx_time,
    output wire                    rrc_rx_arm,
    output wire                    rrc_rx_stop,
    output reg                     rrc_abort,
    output wire                    rrc_sts_arm,
    output wire                    rrc_sts_tx,
    output wire [             2:0] rrc_sts_sess,
    output wire [            31:0] rrc_sts_ctr,
    output wire [    SESSIONS-1:0] rrc_blk_bound,
    output wire [            31:0] rrc_blk_index,
    output wire                    rrc_blk_host,
    output wire                    rrc_key_req,
    output wire [             2:0] rrc_key_sess,
    output wire [             1:0] rrc_key_kind,
    output wire [           127:0] rrc_key_din,
    output reg                     rrc_fifo_rsv,
    output reg  [             7:0] rrc_fifo_rsv_words,
    output wire                    rrc_fifo_rel,
    output wire [             7:0] rrc_fifo_rel_words,
    output wire                    rrc_rec_push,
    output wire [            31:0] rrc_rec_data,
    output reg                     rrc_overrun,
    output wire                    rrc_busy,
    output wire                    rrc_sess_run,
    output wire [    SESSIONS-1:0] rrc_sess_active,
    output wire                    rrc_msg_sel,
    output wire [             6:0] rrc_msg_len,
    output wire [            31:0] rrc_msg_rdata,
    output wire [             4:0] rrc_pay_raddr,
    output wire                    rrc_evt_tx_done,
    output wire                    rrc_evt_rx_done,
    output wire                    rrc_trim_take,
    output wire                    rrc_trim_hold,
    output wire [           127:0] rrc_stat
);


  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_rrc_regs.vh"
  `include "npl_tx_regs.vh"

  // record sizes
  localparam [7:0] RX_RESERVE = NPL_RX_MAX_WORDS + 1;
  localparam [7:0] TX_RESERVE = NPL_TX_WORDS + 1;
  localparam [NPL_RRC_CNT_W-1:0] CNT_MAX = {NPL_RRC_CNT_W{1'b1}};
  localparam [SESSIONS-1:0] SESSION_ONE = 1;

  // config fields
  wire [31:0] cfg_op = cfg[32*NPL_RRC_W_OP+:32];
  wire [NPL_SESS_W-1:0] cfg_sess = cfg_op[NPL_RRC_OP_SESS_LSB+:NPL_SESS_W];
  wire cfg_tx_imm = cfg_op[NPL_RRC_OP_TX_IMM];
  wire cfg_rx_imm = cfg_op[NPL_RRC_OP_RX_IMM];
  wire [NPL_TS_W-1:0] cfg_tx_time = {
    cfg[32*NPL_RRC_W_TX_TIME_HI+:8], cfg[32*NPL_RRC_W_TX_TIME_LO+:32]
  };
  wire [NPL_TS_W-1:0] cfg_rx_time = {
    cfg[32*NPL_RRC_W_RX_TIME_HI+:8], cfg[32*NPL_RRC_W_RX_TIME_LO+:32]
  };
  wire [31:0] cfg_timeout = cfg[32*NPL_RRC_W_RX_TIMEOUT+:32];
  wire [NPL_CTR_W-1:0] cfg_ctr = cfg[32*NPL_RRC_W_STS_CTR+:32];
  wire [31:0] cfg_abort = cfg[32*NPL_RRC_W_ABORT+:32];
  wire [NPL_SESS_W-1:0] cfg_abort_sess = cfg_abort[NPL_RRC_ABORT_SESS_LSB+:NPL_SESS_W];
  wire cfg_abort_one = cfg_abort[NPL_RRC_ABORT_ONE];
  wire [9:0] cfg_tx_margin = hif_cfg_tx[NPL_TX_MARGIN_LSB+:NPL_TX_MARGIN_W];
  wire [15:0] cfg_ant_delay = hif_cfg_tx[NPL_TX_ANT_DELAY_LSB+:NPL_TX_ANT_DELAY_W];

  // commands
  wire cmd_abort = hif_cmd[NPL_CMD_ABORT];
  wire cmd_zeroize = hif_cmd[NPL_CMD_ZEROIZE];
  wire cmd_srst = hif_cmd[NPL_CMD_SRST];
  wire cmd_tx = hif_cmd[NPL_CMD_TX_ARM];
  wire cmd_rx = hif_cmd[NPL_CMD_RX_ARM];
  wire cmd_start = hif_cmd[NPL_CMD_SESS_START];

  // the frame's last SFD symbol must be -1, or it is committed to the preamble cir
  wire [NPL_FRM_NSFD_W-1:0] cfg_nsfd = hif_cfg_frm[NPL_FRM_NSFD_LSB+:NPL_FRM_NSFD_W];
  wire [NPL_TERN_W-1:0] sfd_entry7 = hif_sfd_tbl[7*NPL_TERN_W+:NPL_TERN_W];
  wire [NPL_TERN_W-1:0] sfd_entry15 = hif_sfd_tbl[15*NPL_TERN_W+:NPL_TERN_W];
  wire sfd_ok = (cfg_nsfd == 5'd8) ? (sfd_entry7 == NPL_TERN_NEG) :
      (cfg_nsfd == 5'd16) ? (sfd_entry15 == NPL_TERN_NEG) : 1'b0;
  reg sfd_ok_q;

  reg srst_q;

  // sequencer view
  wire seq_busy;
  wire [2:0] seq_state;
  wire [NPL_SESS_W-1:0] seq_sess;
  wire seq_sched;
  wire seq_tx;
  wire [7:0] seq_reserve;
  wire seq_end;
  wire [NPL_STAT_W-1:0] seq_end_status;
  wire [NPL_TS_W-1:0] seq_end_ts;
  wire [2:0] seq_end_flags;
  wire [6:0] seq_end_len;
  wire seq_pay_vld;
  wire [2:0] seq_pay_index;
  wire [31:0] seq_pay_word;
  wire seq_wait;
  wire seq_rec_done;
  wire [NPL_STAT_W-1:0] seq_rec_status;
  wire [NPL_RTYPE_W-1:0] seq_rec_type;
  wire [NPL_RRC_CNT_W-1:0] abort_count;
  wire seq_key_stop;

  // scheduler and exchange
  wire [SESSIONS-1:0] plan_vld;
  wire [SESSIONS*NPL_TS_W-1:0] plan_arm;
  wire pick_vld;
  wire [NPL_SESS_W-1:0] pick_index;
  wire [NPL_TS_W-1:0] pick_time;
  wire sch_go;
  wire [1:0] sch_kind;
  wire [NPL_SESS_W-1:0] sch_sess;
  wire [7:0] sch_reserve;
  wire [NPL_TS_W-1:0] sch_tx_time;
  wire [NPL_TS_W-1:0] sch_rx_time;
  wire [31:0] sch_timeout;
  wire [31:0] sch_ctr;
  wire sch_bound;
  wire [31:0] sch_blk;
  wire [NPL_STAT_W-1:0] sch_status;
  wire [NPL_RTYPE_W-1:0] sch_rtype;
  wire [31:0] sch_info;
  wire [7:0] sch_msg;
  wire sch_role;
  wire sch_report;
  wire sch_retry_ok;
  wire [3:0] sch_attempt;
  wire [4:0] sch_round;
  wire [NPL_TS_W-1:0] sch_final_time;
  wire [7:0] sch_ident;
  wire [31:0] sch_resp_id;
  wire sch_overrun;
  wire act_vld;
  wire [1:0] act_kind;
  wire anchor_vld;
  wire [NPL_TS_W-1:0] anchor_ts;
  wire rng_done;
  wire rng_push;
  wire [NPL_STAT_W-1:0] rng_status;
  wire [223:0] rng_words;
  wire [191:0] msg_words;
  wire tag_req;
  wire [NPL_SESS_W-1:0] tag_sess;
  wire [127:0] tag_msg;
  wire [4:0] tag_len;
  wire tag_done;
  wire tag_err;
  wire [63:0] tag_value;
  wire draw_req;
  wire [NPL_SESS_W-1:0] draw_sess;
  wire [127:0] draw_block;
  wire [4:0] draw_count;
  wire [1:0] draw_kind;
  wire [3:0] sch_slot;
  wire [3:0] sch_cprime;
  wire draw_done;
  wire draw_err;
  wire [4:0] draw_value;

  // status counters
  reg [NPL_RRC_CNT_W-1:0] refused_count;
  reg [NPL_RRC_CNT_W-1:0] no_room_count;
  reg [31:0] record_count;
  reg [NPL_STAT_W-1:0] last_status;
  reg [NPL_RTYPE_W-1:0] last_type;

  // abort causes
  reg abort_late_q;
  reg drop_late_q;
  wire srst_rise = srst & ~srst_q;
  wire abort_cause = cmd_abort | cmd_zeroize | cmd_srst | srst_rise;
  wire stop_all = cmd_zeroize | cmd_abort & ~cfg_abort_one;
  wire [SESSIONS-1:0] stop = stop_all ? {SESSIONS{1'b1}} :
      cmd_abort ? (SESSION_ONE << cfg_abort_sess) : {SESSIONS{1'b0}};
  wire abort_one_hit = seq_busy & (seq_sess == cfg_abort_sess);
  wire seq_abort_drop = cmd_zeroize | cmd_abort & (~cfg_abort_one | abort_one_hit);
  wire seq_abort = cmd_srst | srst_rise | seq_abort_drop | abort_late_q;
  // an abort that meets the hand-over of a scheduled operation ends it one cycle later
  wire abort_late = sch_go & ~seq_busy & (cmd_srst | srst_rise | cmd_zeroize |
      cmd_abort & (~cfg_abort_one | (sch_sess == cfg_abort_sess)));

  // host arm acceptance, transmit first when both arrive together
  // a host arm in the cycle of a scheduled hand-over is refused, one cycle earlier it wins
  wire arm_blocked = seq_busy | srst | abort_cause | sch_go;
  wire arm_try = (cmd_tx | cmd_rx) & ~arm_blocked;
  wire arm_is_rx = ~cmd_tx;
  wire [7:0] arm_need = arm_is_rx ? RX_RESERVE : TX_RESERVE;
  wire arm_room = hif_fifo_free >= {3'd0, arm_need};
  wire arm_go = arm_try & arm_room;
  wire [1:0] refused_now = {1'b0, cmd_tx & arm_blocked} + {1'b0, cmd_rx & (arm_blocked | cmd_tx)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q <= 1'b0;
      sfd_ok_q <= 1'b0;
      rrc_abort <= 1'b0;
      rrc_fifo_rsv <= 1'b0;
      rrc_fifo_rsv_words <= 8'd0;
      rrc_overrun <= 1'b0;
      abort_late_q <= 1'b0;
      drop_late_q <= 1'b0;
    end else begin
      srst_q <= srst;
      sfd_ok_q <= sfd_ok;
      rrc_abort <= seq_abort | seq_key_stop;
      abort_late_q <= abort_late;
      drop_late_q <= abort_late & (cmd_zeroize | cmd_abort);
      rrc_fifo_rsv <= arm_go | sch_go;
      if (arm_go) begin
        rrc_fifo_rsv_words <= arm_need;
      end else if (sch_go) begin
        rrc_fifo_rsv_words <= sch_reserve;
      end
      rrc_overrun <= arm_try & ~arm_room | sch_overrun;
    end
  end

  npl_rrc_seq #(
      .SESSIONS(SESSIONS)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (seq_abort),
      .abort_drop        (seq_abort_drop | drop_late_q),
      .op_go             (arm_go | sch_go),
      .op_kind           (sch_go ? sch_kind : arm_is_rx ? NPL_OPK_RX : NPL_OPK_TX),
      .op_sched          (sch_go),
      .op_sess           (sch_go ? sch_sess : cfg_sess),
      .op_reserve        (sch_go ? sch_reserve : arm_need),
      .op_tx_imm         (~sch_go & cfg_tx_imm),
      .op_tx_time        (sch_go ? sch_tx_time : cfg_tx_time),
      .op_rx_imm         (~sch_go & cfg_rx_imm),
      .op_rx_time        (sch_go ? sch_rx_time : cfg_rx_time),
      .op_timeout        (sch_go ? sch_timeout : cfg_timeout),
      .op_ctr            (sch_go ? sch_ctr : cfg_ctr),
      .op_bound          (~sch_go | sch_bound),
      .op_blk            (sch_blk),
      .key_block         (key_act_block[seq_sess*32+:32]),
      .op_status         (sch_status),
      .op_rtype          (sch_rtype),
      .op_info           (sch_info),
      .sfd_systime       (sfd_systime),
      .sfd_phase         (sfd_phase),
      .sfd_rx_end        (sfd_rx_end),
      .sfd_rx_status     (sfd_rx_status),
      .frm_sts           (hif_cfg_frm[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W] != {NPL_FRM_NSTS_W{1'b0}}),
      .sfd_end_wait      (sfd_end_wait),
      .sfd_ts_vld        (sfd_ts_vld),
      .sfd_ts            (sfd_ts),
      .sfd_ts_joint      (sfd_ts_joint),
      .trk_ppm_vld       (trk_ppm_vld),
      .trk_ppm           (trk_ppm),
      .trk_ppm_full      (trk_ppm_full),
      .trk_ppm_src       (trk_ppm_src),
      .fp_done           (fp_done),
      .fp_bank           (fp_bank),
      .fp_tap            (fp_tap),
      .fp_frac           (fp_frac),
      .fp_peak_tap       (fp_peak_tap),
      .fp_fp_pow         (fp_fp_pow),
      .fp_peak_pow       (fp_peak_pow),
      .fp_noise          (fp_noise),
      .fp_mpath          (fp_mpath),
      .fp_nlos           (fp_nlos),
      .fp_joint          (fp_joint),
      .sts_chk_done      (sts_chk_done),
      .sts_fail          (sts_fail),
      .sts_chk_res       (sts_chk_res),
      .sts_fp_delta      (sts_fp_delta),
      .pay_rx_phr_vld    (pay_rx_phr_vld),
      .pay_rx_phr        (pay_rx_phr),
      .pay_rx_phr_ok     (pay_rx_phr_ok),
      .pay_rx_done       (pay_rx_done),
      .pay_rx_crc_ok     (pay_rx_crc_ok),
      .pay_rx_len        (pay_rx_len),
      .pay_rx_rdata      (pay_rx_rdata),
      .fe_clip_evt       (fe_clip_evt),
      .tx_done           (tx_done),
      .tx_late           (tx_late),
      .tx_status         (tx_status),
      .tx_ts             (tx_ts),
      .key_ready         (key_ready),
      .cfg_ok            (sfd_ok_q),
      .sts_key_err       (sts_key_err),
      .rng_done          (rng_done),
      .rng_push          (rng_push),
      .rng_status        (rng_status),
      .rng_words         (rng_words),
      .rrc_rx_on         (rrc_rx_on),
      .rrc_tx_arm        (rrc_tx_arm),
      .rrc_tx_immediate  (rrc_tx_immediate),
      .rrc_tx_time       (rrc_tx_time),
      .rrc_rx_arm        (rrc_rx_arm),
      .rrc_rx_stop       (rrc_rx_stop),
      .rrc_sts_arm       (rrc_sts_arm),
      .rrc_sts_tx        (rrc_sts_tx),
      .rrc_sts_sess      (rrc_sts_sess),
      .rrc_sts_ctr       (rrc_sts_ctr),
      .rrc_blk_bound     (rrc_blk_bound),
      .rrc_blk_index     (rrc_blk_index),
      .rrc_blk_host      (rrc_blk_host),
      .rrc_rec_push      (rrc_rec_push),
      .rrc_rec_data      (rrc_rec_data),
      .rrc_fifo_rel      (rrc_fifo_rel),
      .rrc_fifo_rel_words(rrc_fifo_rel_words),
      .rrc_pay_raddr     (rrc_pay_raddr),
      .rrc_evt_tx_done   (rrc_evt_tx_done),
      .rrc_evt_rx_done   (rrc_evt_rx_done),
      .seq_busy          (seq_busy),
      .seq_state         (seq_state),
      .seq_sess          (seq_sess),
      .seq_sched         (seq_sched),
      .seq_tx            (seq_tx),
      .seq_reserve       (seq_reserve),
      .seq_end           (seq_end),
      .seq_end_status    (seq_end_status),
      .seq_end_ts        (seq_end_ts),
      .seq_end_flags     (seq_end_flags),
      .seq_end_len       (seq_end_len),
      .seq_pay_vld       (seq_pay_vld),
      .seq_pay_index     (seq_pay_index),
      .seq_pay_word      (seq_pay_word),
      .seq_wait          (seq_wait),
      .seq_rec_done      (seq_rec_done),
      .seq_trim_take     (rrc_trim_take),
      .seq_rec_status    (seq_rec_status),
      .seq_rec_type      (seq_rec_type),
      .seq_abort_count   (abort_count),
      .seq_key_stop      (seq_key_stop)
  );

  npl_rrc_pick #(
      .SESSIONS(SESSIONS)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .sess_valid(plan_vld),
      .sess_time (plan_arm),
      .pick_any  (pick_vld),
      .pick_index(pick_index),
      .pick_time (pick_time)
  );

  npl_rrc_sched #(
      .SESSIONS(SESSIONS),
      .CIR_TAPS(CIR_TAPS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .systime      (sfd_systime),
      .start        (cmd_start),
      .stop         (stop),
      .hold         (srst | abort_cause | cmd_tx | cmd_rx),
      .sess_cfg     (hif_sess_cfg),
      .frm_cfg      (hif_cfg_frm),
      .tx_margin    (cfg_tx_margin),
      .fifo_free    (hif_fifo_free),
      .sfd_ok       (sfd_ok_q),
      .seq_busy     (seq_busy),
      .seq_sess     (seq_sess),
      .seq_sched    (seq_sched),
      .act_vld      (act_vld),
      .act_kind     (act_kind),
      .anchor_vld   (anchor_vld),
      .anchor_ts    (anchor_ts),
      .pick_vld     (pick_vld),
      .pick_index   (pick_index),
      .pick_time    (pick_time),
      .plan_vld     (plan_vld),
      .plan_arm     (plan_arm),
      .op_go        (sch_go),
      .op_kind      (sch_kind),
      .op_sess      (sch_sess),
      .op_reserve   (sch_reserve),
      .op_tx_time   (sch_tx_time),
      .op_rx_time   (sch_rx_time),
      .op_timeout   (sch_timeout),
      .op_ctr       (sch_ctr),
      .op_bound     (sch_bound),
      .op_blk       (sch_blk),
      .op_status    (sch_status),
      .op_rtype     (sch_rtype),
      .op_info      (sch_info),
      .op_msg       (sch_msg),
      .op_role      (sch_role),
      .op_report    (sch_report),
      .op_retry_ok  (sch_retry_ok),
      .op_attempt   (sch_attempt),
      .op_round     (sch_round),
      .op_final_time(sch_final_time),
      .op_ident     (sch_ident),
      .op_resp_id   (sch_resp_id),
      .overrun      (sch_overrun),
      .draw_req     (draw_req),
      .draw_sess    (draw_sess),
      .draw_block   (draw_block),
      .draw_count   (draw_count),
      .draw_kind    (draw_kind),
      .op_slot      (sch_slot),
      .op_cprime    (sch_cprime),
      .sess_run     (rrc_sess_run),
      .draw_done    (draw_done),
      .draw_err     (draw_err),
      .draw_value   (draw_value)
  );

  npl_rrc_xchg #(
      .SESSIONS(SESSIONS)
  ) u_xchg (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (seq_abort_drop | drop_late_q),
      .stop          (stop),
      .op_go         (sch_go),
      .op_kind       (sch_kind),
      .op_sess       (sch_sess),
      .op_msg        (sch_msg),
      .op_role       (sch_role),
      .op_report     (sch_report),
      .op_retry_ok   (sch_retry_ok),
      .op_attempt    (sch_attempt),
      .op_round      (sch_round),
      .op_blk        (sch_blk),
      .op_final_time (sch_final_time),
      .op_ident      (sch_ident),
      .op_slot       (sch_slot),
      .op_cprime     (sch_cprime),
      .op_resp_id    (sch_resp_id),
      .key_block     (key_act_block),
      .tx_ant_delay  (cfg_ant_delay),
      .seq_sched     (seq_sched),
      .seq_end       (seq_end),
      .seq_end_status(seq_end_status),
      .seq_end_ts    (seq_end_ts),
      .seq_end_flags (seq_end_flags),
      .seq_end_len   (seq_end_len),
      .seq_pay_vld   (seq_pay_vld),
      .seq_pay_index (seq_pay_index),
      .seq_pay_word  (seq_pay_word),
      .seq_wait      (seq_wait),
      .seq_busy      (seq_busy),
      .tag_req       (tag_req),
      .tag_sess      (tag_sess),
      .tag_msg       (tag_msg),
      .tag_len       (tag_len),
      .tag_done      (tag_done),
      .tag_err       (tag_err),
      .tag_value     (tag_value),
      .rng_done      (rng_done),
      .rng_push      (rng_push),
      .rng_status    (rng_status),
      .rng_words     (rng_words),
      .act_vld       (act_vld),
      .act_kind      (act_kind),
      .anchor_vld    (anchor_vld),
      .anchor_ts     (anchor_ts),
      .msg_len       (rrc_msg_len),
      .msg_words     (msg_words),
      .xchg_active   (rrc_sess_active)
  );

  // AES client shared by the exchange's tags and the scheduler's draws, tags first
  wire aes_busy;
  wire aes_done;
  wire aes_error;
  wire aes_flush = seq_abort_drop | drop_late_q;
  reg tag_pend_q;
  reg draw_wait_q;
  reg aes_owner_q;
  reg aes_issued_q;
  wire tag_want = tag_req | tag_pend_q;
  wire aes_free = ~aes_busy & ~aes_issued_q;
  wire issue_tag = tag_want & aes_free;
  wire issue_draw = draw_req & ~draw_wait_q & aes_free & ~tag_want;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pend_q <= 1'b0;
      draw_wait_q <= 1'b0;
      aes_owner_q <= 1'b0;
      aes_issued_q <= 1'b0;
    end else if (aes_flush) begin
      tag_pend_q <= 1'b0;
      draw_wait_q <= 1'b0;
      aes_issued_q <= 1'b0;
    end else begin
      tag_pend_q <= tag_want & ~issue_tag;
      aes_issued_q <= issue_tag | issue_draw;
      if (issue_tag | issue_draw) begin
        aes_owner_q <= issue_draw;
      end
      if (issue_draw) begin
        draw_wait_q <= 1'b1;
      end else if (draw_done | ~draw_req) begin
        draw_wait_q <= 1'b0;
      end
    end
  end

  assign tag_done = aes_done & ~aes_owner_q;
  assign tag_err = aes_error & ~aes_owner_q;
  assign draw_done = aes_done & aes_owner_q;
  assign draw_err = aes_error & aes_owner_q;

  npl_rrc_aes #(
      .SESSIONS(SESSIONS)
  ) u_aes (
      .clk         (clk),
      .rst_n       (rst_n),
      .aes_start   (issue_tag | issue_draw),
      .aes_op      (issue_tag),
      .aes_sess    (issue_tag ? tag_sess : draw_sess),
      .aes_kind    (draw_kind),
      .aes_count   (draw_count),
      .aes_block   (issue_tag ? tag_msg : draw_block),
      .aes_len     (tag_len),
      .aes_flush   (aes_flush),
      .key_ready   (key_ready),
      .aes_busy    (aes_busy),
      .aes_done    (aes_done),
      .aes_error   (aes_error),
      .aes_draw    (draw_value),
      .aes_tag     (tag_value),
      .rrc_key_req (rrc_key_req),
      .rrc_key_sess(rrc_key_sess),
      .rrc_key_kind(rrc_key_kind),
      .rrc_key_din (rrc_key_din),
      .key_rrc_gnt (key_rrc_gnt),
      .key_rrc_vld (key_rrc_vld),
      .key_rrc_err (key_rrc_err),
      .key_rrc_dout(key_rrc_dout)
  );

  // message of a scheduled transmission for the payload encoder
  assign rrc_msg_sel = seq_busy & seq_sched & seq_tx;
  assign rrc_msg_rdata = (pay_txbuf_addr < NPL_MSG_WORDS) ? msg_words[32*pay_txbuf_addr[2:0]+:32] :
      32'd0;

  // refused arm counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_count <= {NPL_RRC_CNT_W{1'b0}};
      no_room_count <= {NPL_RRC_CNT_W{1'b0}};
    end else begin
      if (refused_now != 2'd0) begin
        if (refused_count >= CNT_MAX - 1'b1) begin
          refused_count <= CNT_MAX;
        end else begin
          refused_count <= refused_count + {{(NPL_RRC_CNT_W - 2) {1'b0}}, refused_now};
        end
      end
      if ((arm_try & ~arm_room | sch_overrun) & (no_room_count != CNT_MAX)) begin
        no_room_count <= no_room_count + 1'b1;
      end
    end
  end

  // record counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_count <= 32'd0;
      last_status <= {NPL_STAT_W{1'b0}};
      last_type <= {NPL_RTYPE_W{1'b0}};
    end else if (seq_rec_done) begin
      record_count <= record_count + 32'd1;
      last_status <= seq_rec_status;
      last_type <= seq_rec_type;
    end
  end

  assign rrc_busy = seq_busy;

  // A responder's POLL is recorded before its exchange starts, so a scheduled operation holds the
  // trim from its arm until the exchange has decided on its frame.
  assign rrc_trim_hold = (|rrc_sess_active) | (seq_busy & seq_sched);

  // status words
  wire [31:0] stat_state = {
    8'd0,
    seq_busy ? seq_reserve : 8'd0,
    last_type,
    last_status,
    2'd0,
    rrc_rx_on,
    rrc_busy,
    1'b0,
    seq_state
  };
  assign rrc_stat = {
    {(32 - NPL_RRC_CNT_W) {1'b0}},
    abort_count,
    record_count,
    no_room_count,
    refused_count,
    stat_state
  };


endmodule
