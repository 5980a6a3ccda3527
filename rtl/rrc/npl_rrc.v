module npl_rrc #(
    parameter SESSIONS = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    srst,
    // reserved config words, the session table and the key port wait for the scheduler
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           255:0] cfg,
    input  wire [SESSIONS*256-1:0] hif_sess_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             7:0] hif_cmd,
    input  wire [            10:0] hif_fifo_free,
    input  wire [            39:0] sfd_systime,
    input  wire [             2:0] sfd_phase,
    input  wire                    sfd_rx_end,
    input  wire [             3:0] sfd_rx_status,
    input  wire                    sfd_ts_vld,
    input  wire [            39:0] sfd_ts,
    input  wire                    trk_ppm_vld,
    input  wire [            15:0] trk_ppm,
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
    input  wire                    sts_chk_done,
    input  wire                    sts_fail,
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    key_rrc_gnt,
    input  wire                    key_rrc_vld,
    input  wire [           127:0] key_rrc_dout,
    input  wire                    key_rrc_err,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output wire [    SESSIONS-1:0] rrc_sess_active,
    output wire [             4:0] rrc_pay_raddr,
    output wire                    rrc_evt_tx_done,
    output wire                    rrc_evt_rx_done,
    output wire [           127:0] rrc_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_rrc_regs.vh"

  // record sizes
  localparam [7:0] RX_RESERVE = NPL_RX_MAX_WORDS + 1;
  localparam [7:0] TX_RESERVE = NPL_TX_WORDS + 1;
  localparam [NPL_RRC_CNT_W-1:0] CNT_MAX = {NPL_RRC_CNT_W{1'b1}};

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

  // commands
  wire cmd_abort = hif_cmd[NPL_CMD_ABORT];
  wire cmd_zeroize = hif_cmd[NPL_CMD_ZEROIZE];
  wire cmd_srst = hif_cmd[NPL_CMD_SRST];
  wire cmd_tx = hif_cmd[NPL_CMD_TX_ARM];
  wire cmd_rx = hif_cmd[NPL_CMD_RX_ARM];

  reg srst_q;

  // sequencer view, the exchange side is idle until the scheduler is connected
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */
  wire seq_rec_done;
  wire [NPL_STAT_W-1:0] seq_rec_status;
  wire [NPL_RTYPE_W-1:0] seq_rec_type;
  wire [NPL_RRC_CNT_W-1:0] abort_count;

  // status counters
  reg [NPL_RRC_CNT_W-1:0] refused_count;
  reg [NPL_RRC_CNT_W-1:0] no_room_count;
  reg [31:0] record_count;
  reg [NPL_STAT_W-1:0] last_status;
  reg [NPL_RTYPE_W-1:0] last_type;

  // abort causes
  wire srst_rise = srst & ~srst_q;
  wire abort_cause = cmd_abort | cmd_zeroize | cmd_srst | srst_rise;

  // host arm acceptance, transmit first when both arrive together
  wire arm_blocked = seq_busy | srst | abort_cause;
  wire arm_try = (cmd_tx | cmd_rx) & ~arm_blocked;
  wire arm_is_rx = ~cmd_tx;
  wire [7:0] arm_need = arm_is_rx ? RX_RESERVE : TX_RESERVE;
  wire arm_room = hif_fifo_free >= {3'd0, arm_need};
  wire arm_go = arm_try & arm_room;
  wire [1:0] refused_now = {1'b0, cmd_tx & arm_blocked} + {1'b0, cmd_rx & (arm_blocked | cmd_tx)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q <= 1'b0;
      rrc_abort <= 1'b0;
      rrc_fifo_rsv <= 1'b0;
      rrc_fifo_rsv_words <= 8'd0;
      rrc_overrun <= 1'b0;
    end else begin
      srst_q <= srst;
      rrc_abort <= abort_cause;
      rrc_fifo_rsv <= arm_go;
      if (arm_go) begin
        rrc_fifo_rsv_words <= arm_need;
      end
      rrc_overrun <= arm_try & ~arm_room;
    end
  end

  npl_rrc_seq #(
      .SESSIONS(SESSIONS)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort_cause),
      .op_go             (arm_go),
      .op_kind           (arm_is_rx ? NPL_OPK_RX : NPL_OPK_TX),
      .op_sched          (1'b0),
      .op_sess           (cfg_sess),
      .op_reserve        (arm_need),
      .op_tx_imm         (cfg_tx_imm),
      .op_tx_time        (cfg_tx_time),
      .op_rx_imm         (cfg_rx_imm),
      .op_rx_time        (cfg_rx_time),
      .op_timeout        (cfg_timeout),
      .op_ctr            (cfg_ctr),
      .op_status         (NPL_ST_OK),
      .op_rtype          (NPL_RTYPE_RX),
      .op_info           (32'd0),
      .sfd_systime       (sfd_systime),
      .sfd_phase         (sfd_phase),
      .sfd_rx_end        (sfd_rx_end),
      .sfd_rx_status     (sfd_rx_status),
      .sfd_ts_vld        (sfd_ts_vld),
      .sfd_ts            (sfd_ts),
      .trk_ppm_vld       (trk_ppm_vld),
      .trk_ppm           (trk_ppm),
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
      .sts_chk_done      (sts_chk_done),
      .sts_fail          (sts_fail),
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
      .rng_done          (1'b0),
      .rng_push          (1'b0),
      .rng_status        (NPL_ST_OK),
      .rng_words         (192'd0),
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
      .seq_rec_status    (seq_rec_status),
      .seq_rec_type      (seq_rec_type),
      .seq_abort_count   (abort_count)
  );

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
      if (arm_try & ~arm_room & (no_room_count != CNT_MAX)) begin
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

  // key port and session flags, idle until the session scheduler is built
  assign rrc_key_req = 1'b0;
  assign rrc_key_sess = {NPL_SESS_W{1'b0}};
  assign rrc_key_kind = NPL_KIND_STS;
  assign rrc_key_din = {NPL_AES_W{1'b0}};
  assign rrc_sess_active = {SESSIONS{1'b0}};

endmodule
