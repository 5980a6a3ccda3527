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
    output reg                     rrc_rx_on,
    output reg                     rrc_tx_arm,
    output reg                     rrc_tx_immediate,
    output reg  [            39:0] rrc_tx_time,
    output reg                     rrc_rx_arm,
    output reg                     rrc_rx_stop,
    output reg                     rrc_abort,
    output reg                     rrc_sts_arm,
    output reg                     rrc_sts_tx,
    output reg  [             2:0] rrc_sts_sess,
    output reg  [            31:0] rrc_sts_ctr,
    output wire [    SESSIONS-1:0] rrc_blk_bound,
    output wire                    rrc_key_req,
    output wire [             2:0] rrc_key_sess,
    output wire [             1:0] rrc_key_kind,
    output wire [           127:0] rrc_key_din,
    output reg                     rrc_fifo_rsv,
    output reg  [             7:0] rrc_fifo_rsv_words,
    output reg                     rrc_fifo_rel,
    output reg  [             7:0] rrc_fifo_rel_words,
    output reg                     rrc_rec_push,
    output reg  [            31:0] rrc_rec_data,
    output reg                     rrc_overrun,
    output wire                    rrc_busy,
    output wire [    SESSIONS-1:0] rrc_sess_active,
    output reg  [             4:0] rrc_pay_raddr,
    output reg                     rrc_evt_tx_done,
    output reg                     rrc_evt_rx_done,
    output wire [           127:0] rrc_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_rrc_regs.vh"

  // sequencer states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_TX = 3'd1;
  localparam [STATE_W-1:0] ST_RX_WAIT = 3'd2;
  localparam [STATE_W-1:0] ST_RX_WIN = 3'd3;
  localparam [STATE_W-1:0] ST_FRAME = 3'd4;
  localparam [STATE_W-1:0] ST_RECORD = 3'd5;
  localparam [STATE_W-1:0] ST_KEY = 3'd6;

  // record sizes
  localparam [7:0] RX_RESERVE = NPL_RX_MAX_WORDS + 1;
  localparam [7:0] TX_RESERVE = NPL_TX_WORDS + 1;
  localparam [7:0] RX_FIXED_LEN = NPL_RX_FIXED_WORDS;
  localparam [7:0] TX_OK_LEN = NPL_TX_WORDS;
  localparam [5:0] PAYLOAD_FIRST = NPL_RX_FIXED_WORDS + 1;

  localparam [NPL_TS_W-1:0] CYCLE_TICKS = NPL_TICK_CYCLE;
  localparam [SESSIONS-1:0] SESSION_ONE = 1;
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

  reg [STATE_W-1:0] state;
  reg srst_q;
  reg rx_op;
  reg [NPL_SESS_W-1:0] op_sess;
  reg [7:0] op_reserve;
  reg [NPL_TS_W-1:0] rx_open_time;
  reg rx_imm;
  reg [31:0] window_left;
  reg [SESSIONS-1:0] blk_bound_q;
  reg key_wait_q;
  reg frame_lost_q;
  reg [NPL_TS_W-1:0] tx_ts_q;

  // frame results
  reg [NPL_TS_W-1:0] res_ts;
  reg [NPL_PPM_W-1:0] res_ppm;
  reg [NPL_TAP_W-1:0] res_fp_tap;
  reg [NPL_FRAC_W-1:0] res_fp_frac;
  reg [NPL_TAP_W-1:0] res_peak_tap;
  reg [NPL_POW_W-1:0] res_fp_pow;
  reg [NPL_POW_W-1:0] res_peak_pow;
  reg [NPL_POW_W-1:0] res_noise;
  reg res_mpath;
  reg res_nlos;
  reg res_clip;
  reg res_sts_fail;
  reg [15:0] res_sts_delta;
  reg res_phr_seen;
  reg res_phr_ok;
  reg [NPL_PHR_W-1:0] res_phr;
  reg res_done_seen;
  reg res_crc_ok;
  reg [6:0] res_len;
  reg end_phr_err;
  reg end_crc_err;
  reg [6:0] end_payload_len;

  // record writer
  reg [NPL_RTYPE_W-1:0] rec_type;
  reg [NPL_STAT_W-1:0] rec_status;
  reg [7:0] rec_len;
  reg [7:0] rec_index;
  reg [NPL_REC_SEQ_W-1:0] rec_seq;
  reg release_q;
  reg release_rx_q;
  reg [7:0] release_words_q;

  // status counters
  reg [NPL_RRC_CNT_W-1:0] refused_count;
  reg [NPL_RRC_CNT_W-1:0] no_room_count;
  reg [NPL_RRC_CNT_W-1:0] abort_count;
  reg [31:0] record_count;
  reg [NPL_STAT_W-1:0] last_status;
  reg [NPL_RTYPE_W-1:0] last_type;

  // abort causes
  wire srst_rise = srst & ~srst_q;
  wire abort_cause = cmd_abort | cmd_zeroize | cmd_srst | srst_rise;
  wire in_flight = (state == ST_KEY) | (state == ST_TX) | (state == ST_RX_WAIT) | (state == ST_RX_WIN) |
      (state == ST_FRAME);

  // arm acceptance, transmit first when both arrive together
  wire arm_blocked = (state != ST_IDLE) | srst | abort_cause;
  wire arm_try = (cmd_tx | cmd_rx) & ~arm_blocked;
  wire arm_is_rx = ~cmd_tx;
  wire [7:0] arm_need = arm_is_rx ? RX_RESERVE : TX_RESERVE;
  wire arm_room = hif_fifo_free >= {3'd0, arm_need};
  wire arm_go = arm_try & arm_room;
  wire [15:0] key_ready_all = {{(16 - SESSIONS) {1'b0}}, key_ready};
  wire op_key_ok = key_ready_all[{1'b0, op_sess}];
  wire [SESSIONS-1:0] arm_bound = SESSION_ONE << cfg_sess;
  wire [1:0] refused_now = {1'b0, cmd_tx & arm_blocked} + {1'b0, cmd_rx & (arm_blocked | cmd_tx)};

  // window start compare, one cycle ahead
  wire [NPL_TS_W-1:0] open_diff = rx_open_time - sfd_systime;
  wire open_due = rx_imm | open_diff[NPL_TS_W-1] | (open_diff == {NPL_TS_W{1'b0}});
  wire detected = (sfd_phase != NPL_PH_IDLE) & (sfd_phase != NPL_PH_SEARCH);
  wire window_last = (window_left <= 32'd1);

  // receive result
  wire phr_error = (sfd_rx_status == NPL_ST_PHR_ERROR) | (res_phr_seen & ~res_phr_ok);
  wire crc_error = (sfd_rx_status == NPL_ST_CRC_ERROR) | (res_done_seen & ~res_crc_ok);
  wire no_frame_end = (sfd_rx_status == NPL_ST_NO_FRAME);
  wire sfd_timeout_end = (sfd_rx_status == NPL_ST_SFD_TIMEOUT);
  wire [6:0] payload_len = (res_done_seen & ~phr_error) ? res_len : 7'd0;
  wire [5:0] payload_words = {1'b0, payload_len[6:2]} + {5'd0, |payload_len[1:0]};

  reg [NPL_STAT_W-1:0] end_status;
  reg [7:0] end_len;
  always @(*) begin
    end_len = RX_FIXED_LEN + {2'd0, payload_words};
    if (no_frame_end) begin
      end_status = NPL_ST_NO_FRAME;
      end_len = 8'd0;
    end else if (sfd_timeout_end) begin
      end_status = NPL_ST_SFD_TIMEOUT;
      end_len = 8'd0;
    end else if (phr_error) begin
      end_status = NPL_ST_PHR_ERROR;
      end_len = RX_FIXED_LEN;
    end else if (crc_error) begin
      end_status = NPL_ST_CRC_ERROR;
    end else if (res_sts_fail) begin
      end_status = NPL_ST_STS_FAIL;
    end else begin
      end_status = NPL_ST_OK;
    end
  end

  // record words
  wire [31:0] word_header = {
    rec_type, rec_status, {(8 - NPL_SESS_W) {1'b0}}, op_sess, rec_seq, rec_len
  };
  wire [31:0] word_ts_hi = {
    res_ppm,
    2'd0,
    end_phr_err,
    res_clip,
    res_mpath,
    res_nlos,
    end_crc_err,
    res_sts_fail,
    res_ts[39:32]
  };
  wire [31:0] word_fp = {5'd0, res_peak_tap, res_fp_frac, res_fp_tap};
  wire [31:0] word_pow = {res_peak_pow, res_fp_pow};
  wire [31:0] word_sts = {res_sts_delta, res_noise};
  wire [31:0] word_phr = {9'd0, end_payload_len, res_phr};

  reg [31:0] word_next;
  always @(*) begin
    case (rec_index)
      8'd0: word_next = word_header;
      8'd1: word_next = rx_op ? res_ts[31:0] : tx_ts_q[31:0];
      8'd2: word_next = rx_op ? word_ts_hi : {24'd0, tx_ts_q[39:32]};
      8'd3: word_next = word_fp;
      8'd4: word_next = word_pow;
      8'd5: word_next = word_sts;
      8'd6: word_next = word_phr;
      default: word_next = pay_rx_rdata;
    endcase
  end

  wire record_last = (rec_index == rec_len);

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      srst_q <= 1'b0;
      rx_op <= 1'b0;
      op_sess <= {NPL_SESS_W{1'b0}};
      op_reserve <= 8'd0;
      rx_open_time <= {NPL_TS_W{1'b0}};
      rx_imm <= 1'b0;
      window_left <= 32'd0;
      blk_bound_q <= {SESSIONS{1'b0}};
      key_wait_q <= 1'b0;
      frame_lost_q <= 1'b0;
      end_phr_err <= 1'b0;
      end_crc_err <= 1'b0;
      end_payload_len <= 7'd0;
      rrc_rx_on <= 1'b0;
      rrc_tx_arm <= 1'b0;
      rrc_tx_immediate <= 1'b0;
      rrc_tx_time <= {NPL_TS_W{1'b0}};
      rrc_rx_arm <= 1'b0;
      rrc_rx_stop <= 1'b0;
      rrc_abort <= 1'b0;
      rrc_sts_arm <= 1'b0;
      rrc_sts_tx <= 1'b0;
      rrc_sts_sess <= {NPL_SESS_W{1'b0}};
      rrc_sts_ctr <= {NPL_CTR_W{1'b0}};
      rrc_fifo_rsv <= 1'b0;
      rrc_fifo_rsv_words <= 8'd0;
      rrc_overrun <= 1'b0;
      rec_type <= {NPL_RTYPE_W{1'b0}};
      rec_status <= {NPL_STAT_W{1'b0}};
      rec_len <= 8'd0;
      rec_index <= 8'd0;
      tx_ts_q <= {NPL_TS_W{1'b0}};
      abort_count <= {NPL_RRC_CNT_W{1'b0}};
    end else begin
      srst_q <= srst;
      blk_bound_q <= {SESSIONS{1'b0}};
      frame_lost_q <= (state == ST_FRAME) & ~detected;
      rrc_tx_arm <= 1'b0;
      rrc_rx_arm <= 1'b0;
      rrc_rx_stop <= 1'b0;
      rrc_abort <= abort_cause;
      rrc_sts_arm <= 1'b0;
      rrc_fifo_rsv <= 1'b0;
      rrc_overrun <= arm_try & ~arm_room;

      case (state)
        ST_IDLE: begin
          if (arm_go) begin
            rx_op <= arm_is_rx;
            op_sess <= cfg_sess;
            op_reserve <= arm_need;
            rrc_fifo_rsv <= 1'b1;
            rrc_fifo_rsv_words <= arm_need;
            rec_type <= arm_is_rx ? NPL_RTYPE_RX : NPL_RTYPE_TX;
            rec_index <= 8'd0;
            end_phr_err <= 1'b0;
            end_crc_err <= 1'b0;
            end_payload_len <= 7'd0;
            rx_open_time <= cfg_rx_time - CYCLE_TICKS;
            rx_imm <= cfg_rx_imm;
            window_left <= (cfg_timeout == 32'd0) ? 32'd1 : cfg_timeout;
            rrc_sts_tx <= ~arm_is_rx;
            rrc_sts_sess <= cfg_sess;
            rrc_sts_ctr <= cfg_ctr;
            rrc_tx_immediate <= cfg_tx_imm;
            rrc_tx_time <= cfg_tx_time;
            blk_bound_q <= arm_bound;
            key_wait_q <= 1'b1;
            state <= ST_KEY;
          end
        end

        // the key unit swaps in a pending set one cycle after the boundary
        ST_KEY: begin
          key_wait_q <= 1'b0;
          if (!key_wait_q) begin
            if (!op_key_ok) begin
              rec_status <= NPL_ST_KEY_NOT_READY;
              rec_len <= 8'd0;
              state <= ST_RECORD;
            end else begin
              rrc_sts_arm <= 1'b1;
              if (rx_op) begin
                state <= ST_RX_WAIT;
              end else begin
                rrc_tx_arm <= 1'b1;
                state <= ST_TX;
              end
            end
          end
        end

        ST_TX: begin
          if (tx_done) begin
            tx_ts_q <= tx_ts;
            rec_status <= tx_status;
            rec_len <= (tx_status == NPL_ST_OK) ? TX_OK_LEN : 8'd0;
            state <= ST_RECORD;
          end else if (tx_late) begin
            rec_status <= tx_status;
            rec_len <= 8'd0;
            state <= ST_RECORD;
          end
        end

        ST_RX_WAIT: begin
          if (open_due) begin
            rrc_rx_on <= 1'b1;
            rrc_rx_arm <= 1'b1;
            state <= ST_RX_WIN;
          end
        end

        ST_RX_WIN, ST_FRAME: begin
          if (state == ST_RX_WIN) begin
            window_left <= window_left - 32'd1;
          end
          if (sfd_rx_end) begin
            rrc_rx_on <= 1'b0;
            rec_status <= end_status;
            rec_len <= end_len;
            end_phr_err <= phr_error;
            end_crc_err <= crc_error;
            end_payload_len <= payload_len;
            state <= ST_RECORD;
          end else if ((state == ST_RX_WIN) ? (window_last & ~detected) : (frame_lost_q & ~detected)) begin
            rrc_rx_on <= 1'b0;
            rrc_rx_stop <= 1'b1;
            rec_status <= NPL_ST_NO_FRAME;
            rec_len <= 8'd0;
            state <= ST_RECORD;
          end else if ((state == ST_RX_WIN) & window_last) begin
            state <= ST_FRAME;
          end
        end

        ST_RECORD: begin
          rec_index <= rec_index + 8'd1;
          if (record_last) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      // abort overrides the step above
      if (abort_cause) begin
        rrc_rx_on   <= 1'b0;
        rrc_tx_arm  <= 1'b0;
        rrc_rx_arm  <= 1'b0;
        rrc_sts_arm <= 1'b0;
        if (in_flight) begin
          rrc_rx_stop <= 1'b0;
          rec_status <= NPL_ST_ABORTED;
          rec_len <= 8'd0;
          state <= ST_RECORD;
          if (abort_count != CNT_MAX) begin
            abort_count <= abort_count + 1'b1;
          end
        end
      end
    end
  end

  // frame result capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ts <= {NPL_TS_W{1'b0}};
      res_ppm <= {NPL_PPM_W{1'b0}};
      res_fp_tap <= {NPL_TAP_W{1'b0}};
      res_fp_frac <= {NPL_FRAC_W{1'b0}};
      res_peak_tap <= {NPL_TAP_W{1'b0}};
      res_fp_pow <= {NPL_POW_W{1'b0}};
      res_peak_pow <= {NPL_POW_W{1'b0}};
      res_noise <= {NPL_POW_W{1'b0}};
      res_mpath <= 1'b0;
      res_nlos <= 1'b0;
      res_clip <= 1'b0;
      res_sts_fail <= 1'b0;
      res_sts_delta <= 16'd0;
      res_phr_seen <= 1'b0;
      res_phr_ok <= 1'b0;
      res_phr <= {NPL_PHR_W{1'b0}};
      res_done_seen <= 1'b0;
      res_crc_ok <= 1'b0;
      res_len <= 7'd0;
    end else if (state == ST_IDLE) begin
      res_ts <= {NPL_TS_W{1'b0}};
      res_ppm <= {NPL_PPM_W{1'b0}};
      res_fp_tap <= {NPL_TAP_W{1'b0}};
      res_fp_frac <= {NPL_FRAC_W{1'b0}};
      res_peak_tap <= {NPL_TAP_W{1'b0}};
      res_fp_pow <= {NPL_POW_W{1'b0}};
      res_peak_pow <= {NPL_POW_W{1'b0}};
      res_noise <= {NPL_POW_W{1'b0}};
      res_mpath <= 1'b0;
      res_nlos <= 1'b0;
      res_clip <= 1'b0;
      res_sts_fail <= 1'b0;
      res_sts_delta <= 16'd0;
      res_phr_seen <= 1'b0;
      res_phr_ok <= 1'b0;
      res_phr <= {NPL_PHR_W{1'b0}};
      res_done_seen <= 1'b0;
      res_crc_ok <= 1'b0;
      res_len <= 7'd0;
    end else if ((state == ST_RX_WIN) | (state == ST_FRAME)) begin
      if (sfd_ts_vld) begin
        res_ts <= sfd_ts;
      end
      if (trk_ppm_vld) begin
        res_ppm <= trk_ppm;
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
      if (sts_chk_done) begin
        res_sts_fail  <= sts_fail;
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

  // record output, release and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrc_rec_push <= 1'b0;
      rrc_rec_data <= 32'd0;
      rrc_pay_raddr <= 5'd0;
      rec_seq <= {NPL_REC_SEQ_W{1'b0}};
      release_q <= 1'b0;
      release_rx_q <= 1'b0;
      release_words_q <= 8'd0;
      rrc_fifo_rel <= 1'b0;
      rrc_fifo_rel_words <= 8'd0;
      rrc_evt_tx_done <= 1'b0;
      rrc_evt_rx_done <= 1'b0;
      record_count <= 32'd0;
      last_status <= {NPL_STAT_W{1'b0}};
      last_type <= {NPL_RTYPE_W{1'b0}};
    end else begin
      rrc_rec_push <= (state == ST_RECORD);
      rrc_rec_data <= (state == ST_RECORD) ? word_next : 32'd0;

      if (state != ST_RECORD) begin
        rrc_pay_raddr <= 5'd0;
      end else if (rec_index >= {2'd0, PAYLOAD_FIRST}) begin
        rrc_pay_raddr <= rrc_pay_raddr + 5'd1;
      end

      release_q <= (state == ST_RECORD) & record_last;
      release_rx_q <= rx_op;
      // each pushed word used one reserved word, the rest goes back
      release_words_q <= op_reserve - rec_len - 8'd1;
      rrc_fifo_rel <= release_q;
      rrc_fifo_rel_words <= release_q ? release_words_q : 8'd0;
      rrc_evt_tx_done <= release_q & ~release_rx_q;
      rrc_evt_rx_done <= release_q & release_rx_q;

      if ((state == ST_RECORD) & record_last) begin
        rec_seq <= rec_seq + 1'b1;
        record_count <= record_count + 32'd1;
        last_status <= rec_status;
        last_type <= rec_type;
      end
    end
  end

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

  assign rrc_busy = (state != ST_IDLE);

  // status words
  wire [31:0] stat_state = {
    8'd0,
    (state == ST_IDLE) ? 8'd0 : op_reserve,
    last_type,
    last_status,
    2'd0,
    rrc_rx_on,
    rrc_busy,
    1'b0,
    state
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
  assign rrc_blk_bound = blk_bound_q;
  assign rrc_key_req = 1'b0;
  assign rrc_key_sess = {NPL_SESS_W{1'b0}};
  assign rrc_key_kind = NPL_KIND_STS;
  assign rrc_key_din = {NPL_AES_W{1'b0}};
  assign rrc_sess_active = {SESSIONS{1'b0}};

endmodule
