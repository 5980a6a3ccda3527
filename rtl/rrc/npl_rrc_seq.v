module npl_rrc_seq #(
    parameter SESSIONS = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                abort,
    input  wire                abort_drop,
    input  wire                op_go,
    input  wire [         1:0] op_kind,
    input  wire                op_sched,
    input  wire [         2:0] op_sess,
    input  wire [         7:0] op_reserve,
    input  wire                op_tx_imm,
    input  wire [        39:0] op_tx_time,
    input  wire                op_rx_imm,
    input  wire [        39:0] op_rx_time,
    input  wire [        31:0] op_timeout,
    input  wire [        31:0] op_ctr,
    input  wire                op_bound,
    input  wire [        31:0] op_blk,
    input  wire [        31:0] key_block,
    input  wire [         3:0] op_status,
    input  wire [         3:0] op_rtype,
    input  wire [        31:0] op_info,
    input  wire [        39:0] sfd_systime,
    input  wire [         2:0] sfd_phase,
    input  wire                sfd_rx_end,
    input  wire [         3:0] sfd_rx_status,
    input  wire                frm_sts,
    input  wire                sfd_end_wait,
    input  wire                sfd_ts_vld,
    input  wire [        39:0] sfd_ts,
    input  wire                sfd_ts_joint,
    input  wire                trk_ppm_vld,
    input  wire [        15:0] trk_ppm,
    input  wire                trk_ppm_full,
    input  wire [         1:0] trk_ppm_src,
    input  wire                fp_done,
    input  wire                fp_bank,
    input  wire [         9:0] fp_tap,
    input  wire [         6:0] fp_frac,
    input  wire [         9:0] fp_peak_tap,
    input  wire [        15:0] fp_fp_pow,
    input  wire [        15:0] fp_peak_pow,
    input  wire [        15:0] fp_noise,
    input  wire                fp_mpath,
    input  wire                fp_nlos,
    input  wire                fp_joint,
    input  wire                sts_chk_done,
    input  wire                sts_fail,
    input  wire [         1:0] sts_chk_res,
    input  wire [        15:0] sts_fp_delta,
    input  wire                pay_rx_phr_vld,
    input  wire [        15:0] pay_rx_phr,
    input  wire                pay_rx_phr_ok,
    input  wire                pay_rx_done,
    input  wire                pay_rx_crc_ok,
    input  wire [         6:0] pay_rx_len,
    input  wire [        31:0] pay_rx_rdata,
    input  wire                fe_clip_evt,
    input  wire                tx_done,
    input  wire                tx_late,
    input  wire [         3:0] tx_status,
    input  wire [        39:0] tx_ts,
    input  wire [SESSIONS-1:0] key_ready,
    input  wire                cfg_ok,
    input  wire                sts_key_err,
    input  wire                rng_done,
    input  wire                rng_push,
    input  wire [         3:0] rng_status,
    input  wire [       223:0] rng_words,
    output reg                 rrc_rx_on,
    output reg                 rrc_tx_arm,
    output reg                 rrc_tx_immediate,
    output reg  [        39:0] rrc_tx_time,
    output reg                 rrc_rx_arm,
    output reg                 rrc_rx_stop,
    output reg                 rrc_sts_arm,
    output reg                 rrc_sts_tx,
    output reg  [         2:0] rrc_sts_sess,
    output reg  [        31:0] rrc_sts_ctr,
    output wire [SESSIONS-1:0] rrc_blk_bound,
    output reg  [        31:0] rrc_blk_index,
    output reg                 rrc_blk_host,
    output reg                 rrc_rec_push,
    output reg  [        31:0] rrc_rec_data,
    output reg                 rrc_fifo_rel,
    output reg  [         7:0] rrc_fifo_rel_words,
    output reg  [         4:0] rrc_pay_raddr,
    output reg                 rrc_evt_tx_done,
    output reg                 rrc_evt_rx_done,
    output wire                seq_busy,
    output wire [         2:0] seq_state,
    output wire [         2:0] seq_sess,
    output wire                seq_sched,
    output wire                seq_tx,
    output wire [         7:0] seq_reserve,
    output reg                 seq_end,
    output reg  [         3:0] seq_end_status,
    output reg  [        39:0] seq_end_ts,
    output reg  [         2:0] seq_end_flags,
    output reg  [         6:0] seq_end_len,
    output reg                 seq_pay_vld,
    output reg  [         2:0] seq_pay_index,
    output reg  [        31:0] seq_pay_word,
    output reg                 seq_wait,
    output reg                 seq_rec_done,
    output reg  [         3:0] seq_rec_status,
    output reg  [         3:0] seq_rec_type,
    output reg                 seq_trim_take,
    output reg  [        15:0] seq_abort_count,
    output wire                seq_key_stop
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
  localparam [STATE_W-1:0] ST_RANGE = 3'd7;

  // record sizes
  localparam [7:0] RX_FIXED_LEN = NPL_RX_FIXED_WORDS;
  localparam [7:0] TX_OK_LEN = NPL_TX_WORDS;
  localparam [7:0] RANGE_LEN = NPL_RANGE_WORDS;
  localparam [7:0] INFO_LEN = NPL_SKIP_WORDS;
  localparam [5:0] PAYLOAD_FIRST = NPL_RX_FIXED_WORDS + 1;
  localparam [7:0] PAYLOAD_SNOOP = NPL_RX_FIXED_WORDS + 1 + NPL_MSG_WORDS;

  localparam [NPL_TS_W-1:0] CYCLE_TICKS = NPL_TICK_CYCLE;
  localparam [SESSIONS-1:0] SESSION_ONE = 1;
  localparam [NPL_RRC_CNT_W-1:0] CNT_MAX = {NPL_RRC_CNT_W{1'b1}};

  reg [STATE_W-1:0] state;
  reg rx_op;
  reg rec_op;
  reg sched_op;
  reg [NPL_SESS_W-1:0] op_sess_q;
  reg [7:0] op_reserve_q;
  reg [NPL_TS_W-1:0] rx_open_time;
  reg rx_imm;
  reg [31:0] window_left;
  reg [SESSIONS-1:0] blk_bound_q;
  reg key_wait_q;
  reg key_mask_q;
  reg frame_lost_q;
  reg [NPL_TS_W-1:0] tx_ts_q;
  reg [31:0] info_q;
  reg [7:0] used_q;
  reg drop_range_q;
  reg [31:0] op_blk_q;

  // frame results
  wire [NPL_TS_W-1:0] res_ts;
  wire [NPL_PPM_W-1:0] res_ppm;
  wire res_ppm_full;
  wire [NPL_PPM_SRC_W-1:0] res_ppm_src;
  wire res_fp_joint;
  wire [NPL_STS_CHK_W-1:0] res_sts_chk;
  wire [NPL_TAP_W-1:0] res_fp_tap;
  wire [NPL_FRAC_W-1:0] res_fp_frac;
  wire [NPL_TAP_W-1:0] res_peak_tap;
  wire [NPL_POW_W-1:0] res_fp_pow;
  wire [NPL_POW_W-1:0] res_peak_pow;
  wire [NPL_POW_W-1:0] res_noise;
  wire res_mpath;
  wire res_nlos;
  wire res_clip;
  wire res_sts_fail;
  wire [15:0] res_sts_delta;
  wire res_phr_seen;
  wire res_phr_ok;
  wire [NPL_PHR_W-1:0] res_phr;
  wire res_done_seen;
  wire res_crc_ok;
  wire [6:0] res_len;
  reg end_phr_err;
  reg end_crc_err;
  reg [6:0] end_payload_len;

  // record writer
  reg [NPL_RTYPE_W-1:0] rec_type;
  reg [NPL_STAT_W-1:0] rec_status;
  reg [7:0] rec_len;
  reg [7:0] rec_index;
  reg [NPL_REC_SEQ_W-1:0] rec_seq;
  reg [223:0] rng_words_q;
  reg release_q;
  reg release_rx_q;
  reg release_tx_q;
  reg [7:0] release_words_q;

  wire in_flight = (state == ST_KEY) | (state == ST_TX) | (state == ST_RX_WAIT) | (state == ST_RX_WIN) |
      (state == ST_FRAME);
  wire [15:0] key_ready_all = {{(16 - SESSIONS) {1'b0}}, key_ready};
  wire op_key_ok = key_ready_all[{1'b0, op_sess_q}];
  wire [SESSIONS-1:0] arm_bound = SESSION_ONE << op_sess;
  wire op_is_rx = (op_kind == NPL_OPK_RX);
  wire op_is_rec = (op_kind == NPL_OPK_REC);
  // block distance to the key set's ACT_BLOCK, the upper half taken with the lower borrow
  wire [16:0] blk_rel_lo = {1'b0, op_blk_q[15:0]} - {1'b0, key_block[15:0]};
  wire [15:0] blk_rel_hi = op_blk_q[31:16] - key_block[31:16];
  wire blk_far = blk_rel_lo[16] ? (blk_rel_hi != 16'd1) : (blk_rel_hi != 16'd0);

  // window start compare, one cycle ahead
  wire [NPL_TS_W-1:0] open_diff = rx_open_time - sfd_systime;
  wire open_due = rx_imm | open_diff[NPL_TS_W-1] | (open_diff == {NPL_TS_W{1'b0}});
  wire detected = ((sfd_phase != NPL_PH_IDLE) & (sfd_phase != NPL_PH_SEARCH)) | sfd_end_wait;
  wire window_last = (window_left <= 32'd1);

  // The STS unit clears its key error one cycle after rrc_sts_arm, so the flag of the
  // previous operation is still visible in that cycle and is ignored.
  wire key_refused = sts_key_err & ~key_mask_q;
  wire rx_armed = (state == ST_RX_WAIT) | (state == ST_RX_WIN) | (state == ST_FRAME);
  assign seq_key_stop = rx_armed & key_refused & ~abort & ~(sfd_rx_end & (state != ST_RX_WAIT));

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
    rec_type, rec_status, {(8 - NPL_SESS_W) {1'b0}}, op_sess_q, rec_seq, rec_len
  };
  wire [31:0] word_ts_hi = {
    res_ppm,
    1'b0,
    res_ppm_full,
    end_phr_err,
    res_clip,
    res_mpath,
    res_nlos,
    end_crc_err,
    res_sts_fail,
    res_ts[39:32]
  };
  wire [31:0] word_fp = {res_ppm_src, res_sts_chk, res_fp_joint, res_peak_tap, res_fp_frac, res_fp_tap};
  wire [31:0] word_pow = {res_peak_pow, res_fp_pow};
  wire [31:0] word_sts = {res_sts_delta, res_noise};
  wire [31:0] word_phr = {9'd0, end_payload_len, res_phr};
  wire [2:0] range_index = rec_index[2:0] - 3'd1;
  wire radio_record = (rec_type == NPL_RTYPE_RX) | (rec_type == NPL_RTYPE_TX);
  wire range_wait = sched_op & (radio_record | (rec_type == NPL_RTYPE_SKIP));

  reg [31:0] word_next;
  always @(*) begin
    if (rec_index == 8'd0) begin
      word_next = word_header;
    end else if (rec_type == NPL_RTYPE_RANGE) begin
      word_next = rng_words_q[32*range_index+:32];
    end else if (rec_op) begin
      word_next = info_q;
    end else begin
      case (rec_index)
        8'd1: word_next = rx_op ? res_ts[31:0] : tx_ts_q[31:0];
        8'd2: word_next = rx_op ? word_ts_hi : {24'd0, tx_ts_q[39:32]};
        8'd3: word_next = word_fp;
        8'd4: word_next = word_pow;
        8'd5: word_next = word_sts;
        8'd6: word_next = word_phr;
        default: word_next = pay_rx_rdata;
      endcase
    end
  end

  wire record_last = (rec_index == rec_len);

  // a scheduled frame that passed the STS check with a full fit may move the crystal trim
  wire trim_ok = sched_op & rx_op & (rec_type == NPL_RTYPE_RX) & (rec_status == NPL_ST_OK) &
      (res_sts_chk == NPL_STS_CHK_PASS) & (res_ppm_src == NPL_PPM_SRC_FIT) & res_ppm_full;

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      rx_op <= 1'b0;
      rec_op <= 1'b0;
      sched_op <= 1'b0;
      op_sess_q <= {NPL_SESS_W{1'b0}};
      op_reserve_q <= 8'd0;
      rx_open_time <= {NPL_TS_W{1'b0}};
      rx_imm <= 1'b0;
      window_left <= 32'd0;
      blk_bound_q <= {SESSIONS{1'b0}};
      key_wait_q <= 1'b0;
      key_mask_q <= 1'b0;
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
      rrc_sts_arm <= 1'b0;
      rrc_sts_tx <= 1'b0;
      rrc_sts_sess <= {NPL_SESS_W{1'b0}};
      rrc_sts_ctr <= {NPL_CTR_W{1'b0}};
      rec_type <= {NPL_RTYPE_W{1'b0}};
      rec_status <= {NPL_STAT_W{1'b0}};
      rec_len <= 8'd0;
      rec_index <= 8'd0;
      tx_ts_q <= {NPL_TS_W{1'b0}};
      info_q <= 32'd0;
      used_q <= 8'd0;
      drop_range_q <= 1'b0;
      op_blk_q <= 32'd0;
      rrc_blk_index <= 32'd0;
      rrc_blk_host <= 1'b0;
      rng_words_q <= 224'd0;
      seq_end <= 1'b0;
      seq_end_status <= {NPL_STAT_W{1'b0}};
      seq_wait <= 1'b0;
      seq_abort_count <= {NPL_RRC_CNT_W{1'b0}};
    end else begin
      blk_bound_q <= {SESSIONS{1'b0}};
      frame_lost_q <= (state == ST_FRAME) & ~detected;
      rrc_tx_arm <= 1'b0;
      rrc_rx_arm <= 1'b0;
      rrc_rx_stop <= 1'b0;
      rrc_sts_arm <= 1'b0;
      seq_end <= 1'b0;
      key_mask_q <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (op_go) begin
            rx_op <= op_is_rx;
            rec_op <= op_is_rec;
            sched_op <= op_sched;
            op_sess_q <= op_sess;
            op_reserve_q <= op_reserve;
            used_q <= 8'd0;
            drop_range_q <= 1'b0;
            rec_type <= op_is_rec ? op_rtype : op_is_rx ? NPL_RTYPE_RX : NPL_RTYPE_TX;
            rec_index <= 8'd0;
            end_phr_err <= 1'b0;
            end_crc_err <= 1'b0;
            end_payload_len <= 7'd0;
            rx_open_time <= op_rx_time - CYCLE_TICKS;
            rx_imm <= op_rx_imm;
            window_left <= (op_timeout == 32'd0) ? 32'd1 : op_timeout;
            rrc_sts_tx <= ~op_is_rx;
            rrc_sts_sess <= op_sess;
            rrc_sts_ctr <= op_ctr;
            rrc_tx_immediate <= op_tx_imm;
            rrc_tx_time <= op_tx_time;
            info_q <= op_info;
            if (op_is_rec) begin
              rec_status <= op_status;
              rec_len <= (op_rtype == NPL_RTYPE_SKIP) | (op_rtype == NPL_RTYPE_ERR) ? INFO_LEN :
                  8'd0;
              seq_end <= 1'b1;
              seq_end_status <= op_status;
              state <= ST_RECORD;
            end else begin
              blk_bound_q <= op_bound ? arm_bound : {SESSIONS{1'b0}};
            op_blk_q <= op_blk;
            rrc_blk_index <= op_blk;
            rrc_blk_host <= ~op_sched;
              key_wait_q <= 1'b1;
              state <= ST_KEY;
            end
          end
        end

        // the key unit swaps in a pending set one cycle after the boundary
        ST_KEY: begin
          key_wait_q <= 1'b0;
          if (!key_wait_q) begin
            if (!cfg_ok) begin
              rec_status <= NPL_ST_CFG_ERR;
              rec_len <= 8'd0;
              seq_end <= 1'b1;
              seq_end_status <= NPL_ST_CFG_ERR;
              state <= ST_RECORD;
            end else if (!op_key_ok | (sched_op & blk_far)) begin
              rec_status <= NPL_ST_KEY_NOT_READY;
              rec_len <= 8'd0;
              seq_end <= 1'b1;
              seq_end_status <= NPL_ST_KEY_NOT_READY;
              state <= ST_RECORD;
            end else begin
              rrc_sts_arm <= 1'b1;
              key_mask_q <= 1'b1;
              if (sched_op) begin
                rrc_sts_ctr <= {blk_rel_lo[15:0], rrc_sts_ctr[15:0]};
              end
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
            seq_end <= 1'b1;
            seq_end_status <= tx_status;
            state <= ST_RECORD;
          end else if (tx_late) begin
            rec_status <= tx_status;
            rec_len <= 8'd0;
            seq_end <= 1'b1;
            seq_end_status <= tx_status;
            state <= ST_RECORD;
          end
        end

        // a refused STS key ends the receive before its window opens
        ST_RX_WAIT: begin
          if (key_refused) begin
            rec_status <= NPL_ST_KEY_NOT_READY;
            rec_len <= 8'd0;
            seq_end <= 1'b1;
            seq_end_status <= NPL_ST_KEY_NOT_READY;
            state <= ST_RECORD;
          end else if (open_due) begin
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
            seq_end <= 1'b1;
            seq_end_status <= end_status;
            state <= ST_RECORD;
          end else if (key_refused) begin
            // the receive units are stopped as on an abort, because no STS follows
            rrc_rx_on <= 1'b0;
            rec_status <= NPL_ST_KEY_NOT_READY;
            rec_len <= 8'd0;
            seq_end <= 1'b1;
            seq_end_status <= NPL_ST_KEY_NOT_READY;
            state <= ST_RECORD;
          end else if ((state == ST_RX_WIN) ? (window_last & ~detected) : (frame_lost_q & ~detected)) begin
            rrc_rx_on <= 1'b0;
            rrc_rx_stop <= 1'b1;
            rec_status <= NPL_ST_NO_FRAME;
            rec_len <= 8'd0;
            seq_end <= 1'b1;
            seq_end_status <= NPL_ST_NO_FRAME;
            state <= ST_RECORD;
          end else if ((state == ST_RX_WIN) & window_last) begin
            state <= ST_FRAME;
          end
        end

        ST_RECORD: begin
          rec_index <= rec_index + 8'd1;
          used_q <= used_q + 8'd1;
          if (record_last) begin
            if (range_wait & ~drop_range_q) begin
              seq_wait <= 1'b1;
              state <= ST_RANGE;
            end else begin
              state <= ST_IDLE;
            end
          end
        end

        // a scheduled operation waits for the exchange to decide on a RANGE record
        ST_RANGE: begin
          if (drop_range_q) begin
            seq_wait <= 1'b0;
            state <= ST_IDLE;
          end else if (rng_done) begin
            seq_wait <= 1'b0;
            if (rng_push) begin
              rec_type <= NPL_RTYPE_RANGE;
              rec_status <= rng_status;
              rec_len <= RANGE_LEN;
              rec_index <= 8'd0;
              rng_words_q <= rng_words;
              state <= ST_RECORD;
            end else begin
              state <= ST_IDLE;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase

      // abort overrides the step above
      if (abort_drop) begin
        drop_range_q <= 1'b1;
      end
      if (abort) begin
        rrc_rx_on   <= 1'b0;
        rrc_tx_arm  <= 1'b0;
        rrc_rx_arm  <= 1'b0;
        rrc_sts_arm <= 1'b0;
        if (in_flight) begin
          rrc_rx_stop <= 1'b0;
          rec_status <= NPL_ST_ABORTED;
          rec_len <= 8'd0;
          seq_end <= 1'b1;
          seq_end_status <= NPL_ST_ABORTED;
          state <= ST_RECORD;
          if (seq_abort_count != CNT_MAX) begin
            seq_abort_count <= seq_abort_count + 1'b1;
          end
        end
      end
    end
  end

  // frame result capture
  npl_rrc_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (state == ST_IDLE),
      .capture       ((state == ST_RX_WIN) | (state == ST_FRAME)),
      .detected      (detected),
      .sts_expected  (frm_sts),
      .sfd_ts        (sfd_ts),
      .sfd_ts_vld    (sfd_ts_vld),
      .sfd_ts_joint  (sfd_ts_joint),
      .trk_ppm_vld   (trk_ppm_vld),
      .trk_ppm       (trk_ppm),
      .trk_ppm_full  (trk_ppm_full),
      .trk_ppm_src   (trk_ppm_src),
      .fp_done       (fp_done),
      .fp_bank       (fp_bank),
      .fp_tap        (fp_tap),
      .fp_frac       (fp_frac),
      .fp_peak_tap   (fp_peak_tap),
      .fp_fp_pow     (fp_fp_pow),
      .fp_peak_pow   (fp_peak_pow),
      .fp_noise      (fp_noise),
      .fp_mpath      (fp_mpath),
      .fp_nlos       (fp_nlos),
      .fp_joint      (fp_joint),
      .sts_chk_done  (sts_chk_done),
      .sts_fail      (sts_fail),
      .sts_chk_res   (sts_chk_res),
      .sts_fp_delta  (sts_fp_delta),
      .pay_rx_phr_vld(pay_rx_phr_vld),
      .pay_rx_phr    (pay_rx_phr),
      .pay_rx_phr_ok (pay_rx_phr_ok),
      .pay_rx_done   (pay_rx_done),
      .pay_rx_crc_ok (pay_rx_crc_ok),
      .pay_rx_len    (pay_rx_len),
      .fe_clip_evt   (fe_clip_evt),
      .res_ts        (res_ts),
      .res_ppm       (res_ppm),
      .res_ppm_full  (res_ppm_full),
      .res_ppm_src   (res_ppm_src),
      .res_fp_joint  (res_fp_joint),
      .res_sts_chk   (res_sts_chk),
      .res_fp_tap    (res_fp_tap),
      .res_fp_frac   (res_fp_frac),
      .res_peak_tap  (res_peak_tap),
      .res_fp_pow    (res_fp_pow),
      .res_peak_pow  (res_peak_pow),
      .res_noise     (res_noise),
      .res_mpath     (res_mpath),
      .res_nlos      (res_nlos),
      .res_clip      (res_clip),
      .res_sts_fail  (res_sts_fail),
      .res_sts_delta (res_sts_delta),
      .res_phr_seen  (res_phr_seen),
      .res_phr_ok    (res_phr_ok),
      .res_phr       (res_phr),
      .res_done_seen (res_done_seen),
      .res_crc_ok    (res_crc_ok),
      .res_len       (res_len)
  );

  // end of the radio step, for the exchange
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_end_ts <= {NPL_TS_W{1'b0}};
      seq_end_flags <= 3'd0;
      seq_end_len <= 7'd0;
    end else if (seq_end) begin
      seq_end_ts <= rx_op ? res_ts : tx_ts_q;
      seq_end_flags <= rx_op ? {res_clip, res_mpath, res_nlos} : 3'd0;
      seq_end_len <= end_payload_len;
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
      release_tx_q <= 1'b0;
      release_words_q <= 8'd0;
      rrc_fifo_rel <= 1'b0;
      rrc_fifo_rel_words <= 8'd0;
      rrc_evt_tx_done <= 1'b0;
      rrc_evt_rx_done <= 1'b0;
      seq_pay_vld <= 1'b0;
      seq_pay_index <= 3'd0;
      seq_pay_word <= 32'd0;
      seq_rec_done <= 1'b0;
      seq_rec_status <= {NPL_STAT_W{1'b0}};
      seq_rec_type <= {NPL_RTYPE_W{1'b0}};
      seq_trim_take <= 1'b0;
    end else begin
      rrc_rec_push <= (state == ST_RECORD);
      rrc_rec_data <= (state == ST_RECORD) ? word_next : 32'd0;

      // payload words of a received message, for the exchange
      seq_pay_vld <= (state == ST_RECORD) & rx_op & (rec_type == NPL_RTYPE_RX) &
          (rec_index >= {2'd0, PAYLOAD_FIRST}) & (rec_index < PAYLOAD_SNOOP);
      seq_pay_index <= rec_index[2:0] - PAYLOAD_FIRST[2:0];
      seq_pay_word <= pay_rx_rdata;

      if (state != ST_RECORD) begin
        rrc_pay_raddr <= 5'd0;
      end else if (rec_index >= {2'd0, PAYLOAD_FIRST}) begin
        rrc_pay_raddr <= rrc_pay_raddr + 5'd1;
      end

      release_q <= ((state == ST_RECORD) & record_last & (~range_wait | drop_range_q)) |
          ((state == ST_RANGE) & (drop_range_q | rng_done & ~rng_push));
      release_rx_q <= rx_op & ~rec_op;
      release_tx_q <= ~rx_op & ~rec_op;
      // each pushed word used one reserved word, the rest goes back
      release_words_q <= op_reserve_q - used_q - ((state == ST_RECORD) ? 8'd1 : 8'd0);
      rrc_fifo_rel <= release_q;
      rrc_fifo_rel_words <= release_q ? release_words_q : 8'd0;
      rrc_evt_tx_done <= release_q & release_tx_q;
      rrc_evt_rx_done <= release_q & release_rx_q;

      seq_rec_done <= (state == ST_RECORD) & record_last;
      seq_trim_take <= (state == ST_RECORD) & record_last & trim_ok;
      if ((state == ST_RECORD) & record_last) begin
        rec_seq <= rec_seq + 1'b1;
        seq_rec_status <= rec_status;
        seq_rec_type <= rec_type;
      end
    end
  end

  assign seq_busy = (state != ST_IDLE);
  assign seq_state = state;
  assign seq_sess = op_sess_q;
  assign seq_sched = sched_op;
  assign seq_tx = ~rx_op & ~rec_op;
  assign seq_reserve = op_reserve_q;
  assign rrc_blk_bound = blk_bound_q;

endmodule
