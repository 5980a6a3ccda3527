// round controller and result FIFO with an abstract radio and host
module npl_rrc_formal (
    input logic         clk,
    input logic [  7:0] host_cmd,
    input logic         host_pop,
    input logic [255:0] cfg,
    input logic [255:0] cfg_frm,
    input logic [ 31:0] sfd_tbl,
    input logic [255:0] cfg_tx,
    input logic [511:0] sess_cfg,
    input logic [ 63:0] key_act_block,
    input logic [  4:0] pay_txbuf_addr,
    input logic [ 39:0] systime_init,
    input logic [  2:0] sfd_phase,
    input logic         sfd_rx_end,
    input logic [  3:0] sfd_rx_status,
    input logic         sfd_end_wait,
    input logic         sfd_ts_vld,
    input logic         sfd_ts_joint,
    input logic [ 39:0] sfd_ts,
    input logic         trk_ppm_vld,
    input logic [ 15:0] trk_ppm,
    input logic         trk_ppm_full,
    input logic         fp_done,
    input logic         fp_bank,
    input logic [  9:0] fp_tap,
    input logic [  6:0] fp_frac,
    input logic [  9:0] fp_peak_tap,
    input logic [ 15:0] fp_fp_pow,
    input logic [ 15:0] fp_peak_pow,
    input logic [ 15:0] fp_noise,
    input logic         fp_mpath,
    input logic         fp_nlos,
    input logic         sts_chk_done,
    input logic         sts_fail,
    input logic [ 15:0] sts_fp_delta,
    input logic         pay_rx_phr_vld,
    input logic [ 15:0] pay_rx_phr,
    input logic         pay_rx_phr_ok,
    input logic         pay_rx_done,
    input logic         pay_rx_crc_ok,
    input logic [  6:0] pay_rx_len,
    input logic [ 31:0] pay_rx_rdata,
    input logic         fe_clip_evt,
    input logic         tx_done,
    input logic         tx_late,
    input logic [  3:0] tx_status,
    input logic [ 39:0] tx_ts,
    input logic [  1:0] key_ready,
    input logic         sts_key_err,
    input logic         key_rrc_gnt,
    input logic         key_rrc_vld,
    input logic [127:0] key_rrc_dout,
    input logic         key_rrc_err
);

  localparam int SESSIONS = 2;
  localparam logic [2:0] PH_SEARCH = 3'd1;
  localparam logic [3:0] TYPE_RX = 4'd1;
  localparam logic [3:0] TYPE_TX = 4'd2;
  localparam logic [3:0] TYPE_SKIP = 4'd4;
  localparam logic [3:0] TYPE_ERR = 4'd5;
  localparam logic [3:0] ST_SLOT_MISSED = 4'd13;
  localparam logic [1:0] KIND_TX = 2'd0;
  localparam logic [1:0] KIND_RX = 2'd1;
  localparam logic [1:0] KIND_REC = 2'd2;
  localparam logic [7:0] SCHED_RX_RESERVE = 8'd47;
  localparam logic [7:0] SCHED_TX_RESERVE = 8'd11;
  localparam logic [7:0] SKIP_RESERVE = 8'd10;
  localparam logic [7:0] MISS_RESERVE = 8'd9;
  localparam logic [7:0] ERR_RESERVE = 8'd2;
  localparam logic [7:0] RX_RESERVE = 8'd39;
  localparam int CMD_SRST = 0;
  localparam int CMD_TX_ARM = 3;
  localparam int CMD_RX_ARM = 4;
  localparam int CMD_SESS_START = 7;
  localparam int SRST_CYCLES = 16;

  // reset for the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // soft reset, 16 cycles from the command
  logic [4:0] srst_left;
  logic srst;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) srst_left <= '0;
    else if (host_cmd[CMD_SRST]) srst_left <= 5'(SRST_CYCLES);
    else if (srst_left != 0) srst_left <= srst_left - 1'b1;
  end
  assign srst = srst_left != 0;

  // system time advances by one cycle of ticks
  logic [39:0] systime;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) systime <= {systime_init[39:10], 10'd0};
    else systime <= systime + 40'd1024;
  end

  wire        rrc_rx_on;
  wire        rrc_tx_arm;
  wire        rrc_tx_immediate;
  wire [39:0] rrc_tx_time;
  wire        rrc_rx_arm;
  wire        rrc_rx_stop;
  wire        rrc_abort;
  wire        rrc_sts_arm;
  wire        rrc_sts_tx;
  wire [ 2:0] rrc_sts_sess;
  wire [31:0] rrc_sts_ctr;
  wire [ 1:0] rrc_blk_bound;
  wire [31:0] rrc_blk_index;
  wire        rrc_blk_host;
  wire        rrc_msg_sel;
  wire [ 6:0] rrc_msg_len;
  wire [31:0] rrc_msg_rdata;
  wire        rrc_key_req;
  wire [ 2:0] rrc_key_sess;
  wire [ 1:0] rrc_key_kind;
  wire [127:0] rrc_key_din;
  wire        rrc_fifo_rsv;
  wire [ 7:0] rrc_fifo_rsv_words;
  wire        rrc_fifo_rel;
  wire [ 7:0] rrc_fifo_rel_words;
  wire        rrc_rec_push;
  wire [31:0] rrc_rec_data;
  wire        rrc_overrun;
  wire        rrc_busy;
  wire [ 1:0] rrc_sess_active;
  wire [ 4:0] rrc_pay_raddr;
  wire        rrc_evt_tx_done;
  wire        rrc_evt_rx_done;
  wire [127:0] rrc_stat;

  wire        fifo_head_ok;
  wire [31:0] fifo_head_data;
  wire [ 9:0] fifo_used;
  wire [ 9:0] fifo_free;
  wire        fifo_empty;
  wire        fifo_record_done;
  wire        fifo_pop = host_pop && !fifo_empty;

  // host arms of the last cycles, which own the next reservation
  logic [3:0] host_recent;

  // abstract radio: a receive runs from its arm to its end, a transmission to done or late
  logic rx_live;
  logic tx_live;
  logic key_open;

  npl_rrc #(
      .SESSIONS(SESSIONS)
  ) u_rrc (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .cfg               (cfg),
      .hif_cfg_frm       (cfg_frm),
      .hif_sfd_tbl       (sfd_tbl),
      .hif_cfg_tx        (cfg_tx),
      .hif_sess_cfg      (sess_cfg),
      .hif_cmd           (host_cmd),
      .hif_fifo_free     ({1'b0, fifo_free}),
      .sfd_systime       (systime),
      .sfd_phase         (sfd_phase),
      .sfd_rx_end        (sfd_rx_end),
      .sfd_rx_status     (sfd_rx_status),
      .sfd_end_wait      (sfd_end_wait),
      .sfd_ts_vld        (sfd_ts_vld),
      .sfd_ts_joint      (sfd_ts_joint),
      .sfd_ts            (sfd_ts),
      .trk_ppm_vld       (trk_ppm_vld),
      .trk_ppm           (trk_ppm),
      .trk_ppm_full      (trk_ppm_full),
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
      .tx_busy           (tx_live),
      .tx_done           (tx_done),
      .tx_late           (tx_late),
      .tx_status         (tx_status),
      .tx_ts             (tx_ts),
      .key_ready         (key_ready),
      .sts_key_err       (sts_key_err),
      .key_rrc_gnt       (key_rrc_gnt),
      .key_rrc_vld       (key_rrc_vld),
      .key_rrc_dout      (key_rrc_dout),
      .key_rrc_err       (key_rrc_err),
      .key_act_block     (key_act_block),
      .pay_txbuf_addr    (pay_txbuf_addr),
      .rrc_rx_on         (rrc_rx_on),
      .rrc_tx_arm        (rrc_tx_arm),
      .rrc_tx_immediate  (rrc_tx_immediate),
      .rrc_tx_time       (rrc_tx_time),
      .rrc_rx_arm        (rrc_rx_arm),
      .rrc_rx_stop       (rrc_rx_stop),
      .rrc_abort         (rrc_abort),
      .rrc_sts_arm       (rrc_sts_arm),
      .rrc_sts_tx        (rrc_sts_tx),
      .rrc_sts_sess      (rrc_sts_sess),
      .rrc_sts_ctr       (rrc_sts_ctr),
      .rrc_blk_bound     (rrc_blk_bound),
      .rrc_blk_index     (rrc_blk_index),
      .rrc_blk_host      (rrc_blk_host),
      .rrc_key_req       (rrc_key_req),
      .rrc_key_sess      (rrc_key_sess),
      .rrc_key_kind      (rrc_key_kind),
      .rrc_key_din       (rrc_key_din),
      .rrc_fifo_rsv      (rrc_fifo_rsv),
      .rrc_fifo_rsv_words(rrc_fifo_rsv_words),
      .rrc_fifo_rel      (rrc_fifo_rel),
      .rrc_fifo_rel_words(rrc_fifo_rel_words),
      .rrc_rec_push      (rrc_rec_push),
      .rrc_rec_data      (rrc_rec_data),
      .rrc_overrun       (rrc_overrun),
      .rrc_busy          (rrc_busy),
      .rrc_sess_active   (rrc_sess_active),
      .rrc_msg_sel       (rrc_msg_sel),
      .rrc_msg_len       (rrc_msg_len),
      .rrc_msg_rdata     (rrc_msg_rdata),
      .rrc_pay_raddr     (rrc_pay_raddr),
      .rrc_evt_tx_done   (rrc_evt_tx_done),
      .rrc_evt_rx_done   (rrc_evt_rx_done),
      .rrc_stat          (rrc_stat)
  );

  npl_hif_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rrc_rec_push),
      .push_data  (rrc_rec_data),
      .rsv        (rrc_fifo_rsv),
      .rsv_words  (rrc_fifo_rsv_words),
      .rel        (rrc_fifo_rel),
      .rel_words  (rrc_fifo_rel_words),
      .head_req   (fifo_pop),
      .pop        (fifo_pop),
      .head_ok    (fifo_head_ok),
      .head_data  (fifo_head_data),
      .used       (fifo_used),
      .free       (fifo_free),
      .empty      (fifo_empty),
      .record_done(fifo_record_done)
  );

  logic [511:0] sess_cfg_q;
  logic sess_seen;
  always_ff @(posedge clk) begin
    sess_cfg_q <= sess_cfg;
    sess_seen <= rst_n;
  end

  logic end_wait_q;
  logic [2:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wait_q <= 1'b0;
      phase_q    <= 3'd0;
    end else begin
      end_wait_q <= sfd_end_wait;
      phase_q    <= sfd_phase;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_live  <= 1'b0;
      tx_live  <= 1'b0;
      key_open <= 1'b0;
    end else begin
      if (rrc_rx_arm) rx_live <= 1'b1;
      else if (sfd_rx_end || rrc_abort || srst || (rrc_rx_stop && sfd_phase <= PH_SEARCH)) rx_live <= 1'b0;
      if (rrc_tx_arm) tx_live <= 1'b1;
      else if (tx_done || tx_late || rrc_abort || srst) tx_live <= 1'b0;
      if (key_rrc_gnt) key_open <= 1'b1;
      else if (key_rrc_vld || key_rrc_err) key_open <= 1'b0;
    end
  end

  // radio and key unit as the interface manual states them
  always_comb begin
    if (rst_n) begin
      if (!rx_live) begin
        assume (sfd_phase == 3'd0);
        assume (!sfd_rx_end && !sfd_ts_vld && !trk_ppm_vld && !fp_done && !sts_chk_done);
        assume (!pay_rx_phr_vld && !pay_rx_done);
      end
      if (sfd_rx_end) assume (sfd_phase > PH_SEARCH || end_wait_q);
      // a frame that has ended waits in IDLE for its timestamp
      if (sfd_end_wait) assume (rx_live && sfd_phase == 3'd0);
      if (sfd_end_wait && !end_wait_q) assume (phase_q > PH_SEARCH);
      assume (!(tx_done && tx_late));
      if (tx_done || tx_late) assume (tx_live && !rrc_tx_arm);
      if (key_rrc_gnt) assume (rrc_key_req && !key_open);
      if (key_rrc_vld || key_rrc_err) assume (key_open && !(key_rrc_vld && key_rrc_err));
      // session table writes are refused while a session runs
      if (sess_seen && rrc_sess_active != '0) assume (sess_cfg == sess_cfg_q);
    end
  end

  // properties: every armed receive ends in exactly one RX record
  logic       op_open;
  logic       op_rx;
  logic       op_rx_host;
  logic [3:0] op_rx_records;
  logic [7:0] words_left;
  wire        header_now = rrc_rec_push && words_left == 8'd0;
  wire        rx_header = header_now && rrc_rec_data[31:28] == TYPE_RX;
  wire        rx_missed = rx_header && rrc_rec_data[27:24] == ST_SLOT_MISSED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open <= 1'b0;
      op_rx <= 1'b0;
      op_rx_host <= 1'b0;
      op_rx_records <= '0;
      words_left <= '0;
    end else begin
      if (rrc_fifo_rel) op_open <= 1'b0;
      if (rrc_fifo_rsv) begin
        op_open <= 1'b1;
        op_rx_host <= host_recent != '0;
        op_rx <= rrc_fifo_rsv_words >= RX_RESERVE;
        op_rx_records <= '0;
      end else if (rx_header && op_rx && op_rx_records != 4'hF) begin
        op_rx_records <= op_rx_records + 1'b1;
      end
      if (rrc_rec_push) words_left <= header_now ? rrc_rec_data[7:0] : words_left - 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rrc_fifo_rel) assert (op_open && op_rx_records == (op_rx ? 4'd1 : 4'd0));
      // a slot that the sequencer missed is reported as an RX or TX record of its own
      if (rx_header) assert (op_open && !rrc_fifo_rsv && (op_rx ? op_rx_records == 4'd0 : rx_missed));
      if (rrc_rx_arm || rrc_rx_on) assert (op_open && op_rx);
      if (rrc_fifo_rsv) assert (!op_open || rrc_fifo_rel);
    end
  end

  // lemmas of the record induction: the header tracker follows the record writer
  localparam logic [2:0] ST_RECORD = 3'd5;
  localparam logic [2:0] ST_RANGE = 3'd7;
  localparam logic [2:0] ST_TX = 3'd1;
  localparam logic [2:0] ST_RX_WAIT = 3'd2;
  localparam logic [2:0] ST_RX_WIN = 3'd3;
  localparam logic [2:0] ST_FRAME = 3'd4;
  localparam logic [3:0] TYPE_RANGE = 4'd3;
  logic       writing_last;
  logic [7:0] index_last;
  logic [7:0] len_last;
  logic [3:0] type_last;
  logic [3:0] status_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_last <= 1'b0;
      index_last <= '0;
      len_last <= '0;
      type_last <= '0;
      status_last <= '0;
    end else begin
      writing_last <= u_rrc.u_seq.state == ST_RECORD;
      index_last <= u_rrc.u_seq.rec_index;
      len_last <= u_rrc.u_seq.rec_len;
      type_last <= u_rrc.u_seq.rec_type;
      status_last <= u_rrc.u_seq.rec_status;
    end
  end

  always_comb begin
    if (rst_n) begin
      aux_push : assert (rrc_rec_push == writing_last);
      if (!rrc_rec_push) aux_between : assert (words_left == 8'd0);
      if (rrc_rec_push) begin
        aux_index : assert (index_last <= len_last);
        aux_words : assert (words_left == (index_last == 8'd0 ? 8'd0 : len_last - index_last + 8'd1));
        if (index_last == 8'd0) aux_header : assert (rrc_rec_data[7:0] == len_last && rrc_rec_data[31:28] == type_last);
      end
      if (u_rrc.u_seq.state == ST_RECORD) aux_writer : assert (u_rrc.u_seq.rec_index <= u_rrc.u_seq.rec_len);
      if (u_rrc.u_seq.in_flight) aux_flight : assert (u_rrc.u_seq.rec_index == 8'd0);
      if (rrc_rec_push && index_last == 8'd0) aux_status : assert (rrc_rec_data[27:24] == status_last);
    end
  end

  // the operation that the tracker holds open is the sequencer's, and its RX record is
  // counted once the header has gone out
  wire       seq_rx = u_rrc.u_seq.rx_op;
  wire [2:0] seq_state = u_rrc.u_seq.state;
  wire [3:0] seq_type = u_rrc.u_seq.rec_type;
  wire       seq_release = u_rrc.u_seq.release_q;
  wire [3:0] rx_counted = op_rx_records + 4'(rx_header && op_rx);

  always_comb begin
    if (rst_n) begin
      if (u_rrc.arm_go || u_rrc.sch_go) aux_go_idle : assert (!u_rrc.seq_busy);
      if (rrc_fifo_rsv) aux_rsv : assert (u_rrc.seq_busy && (rrc_fifo_rsv_words >= RX_RESERVE) == seq_rx);
      if (u_rrc.seq_busy) aux_busy_open : assert (op_open || rrc_fifo_rsv);
      if (op_open && !rrc_fifo_rsv) aux_op_kind : assert (op_rx == seq_rx);
      if (op_open && !u_rrc.seq_busy) aux_done : assert (seq_release || rrc_fifo_rel);
      if (seq_release) aux_release : assert (!u_rrc.seq_busy && op_open && !rrc_fifo_rsv && !rrc_fifo_rel);
      if (rrc_fifo_rel) aux_rel : assert (op_open && (!u_rrc.seq_busy || rrc_fifo_rsv));
      aux_count : assert (op_rx_records <= 4'd1 && (op_rx || op_rx_records == 4'd0));
      if (u_rrc.seq_busy && !seq_rx && seq_type == TYPE_RX) begin
        aux_missed : assert (u_rrc.u_seq.rec_op && u_rrc.u_seq.rec_status == ST_SLOT_MISSED);
      end
      if (u_rrc.seq_busy && seq_rx) begin
        aux_rx_type : assert (seq_type == TYPE_RX || seq_type == TYPE_RANGE && seq_state == ST_RECORD);
      end
      if (srst && u_rrc.srst_q) aux_srst : assert (!u_rrc.u_seq.in_flight || u_rrc.abort_late_q);
      if (tx_live) aux_tx_live : assert (seq_state == ST_TX || rrc_abort && seq_state == ST_RECORD);
      if (seq_state == ST_TX) aux_tx_state : assert (!seq_rx && !u_rrc.u_seq.rec_op && (tx_live || rrc_tx_arm));
      if (rrc_tx_arm) aux_tx_arm : assert (seq_state == ST_TX);
      if (rrc_rx_on) aux_rx_on : assert (seq_state == ST_RX_WIN || seq_state == ST_FRAME);
      if (rrc_rx_arm) aux_rx_arm : assert (seq_state == ST_RX_WIN);
      if (seq_state == ST_RX_WAIT || seq_state == ST_RX_WIN || seq_state == ST_FRAME) aux_rx_state : assert (seq_rx);
      if (op_open && !rrc_fifo_rsv && op_rx) begin
        if (u_rrc.u_seq.in_flight) aux_rx_flight : assert (rx_counted == 4'd0 && seq_type == TYPE_RX);
        if (seq_state == ST_RECORD && seq_type == TYPE_RX) aux_rx_writing : assert (rx_counted == 4'(u_rrc.u_seq.rec_index != 8'd0));
        if (seq_state == ST_RECORD && seq_type != TYPE_RX || seq_state == ST_RANGE || !u_rrc.seq_busy) begin
          aux_rx_written : assert (rx_counted == 4'd1);
        end
      end
    end
  end

  // properties: no two transmissions overlap, and the receiver is off during one
  always_comb begin
    if (rst_n) begin
      if (rrc_tx_arm) assert (!tx_live && !rrc_rx_on && !rrc_rx_arm);
      if (tx_live) assert (!rrc_rx_on && !rrc_rx_arm);
      if (rrc_tx_arm) assert (op_open && !op_rx);
    end
  end

  // property: a scheduled transmission goes out at the time the scheduler planned, which
  // the scheduler's own proof places inside its slot
  logic        sched_op_q;
  logic [39:0] sched_time_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_op_q <= 1'b0;
      sched_time_q <= '0;
    end else if (u_rrc.sch_go) begin
      sched_op_q <= 1'b1;
      sched_time_q <= u_rrc.sch_tx_time;
    end else if (u_rrc.arm_go) begin
      sched_op_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rrc_tx_arm && sched_op_q) assert (!rrc_tx_immediate && rrc_tx_time == sched_time_q);
    end
  end

  // handshakes of the sequencer and the draws, which the scheduler's slot proof assumes
  logic sch_go_last;
  logic sched_open;
  logic sched_anchored;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_go_last <= 1'b0;
      sched_open <= 1'b0;
      sched_anchored <= 1'b0;
    end else begin
      sch_go_last <= u_rrc.sch_go;
      if (u_rrc.sch_go) sched_open <= 1'b1;
      else if (u_rrc.act_vld) sched_open <= 1'b0;
      if (u_rrc.sch_go) sched_anchored <= 1'b0;
      else if (u_rrc.anchor_vld) sched_anchored <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (sch_go_last) assert (u_rrc.seq_busy && u_rrc.seq_sched);
`ifndef NPL_FREE_SCHED
      if (u_rrc.act_vld) assert (u_rrc.seq_busy && u_rrc.seq_sched && sched_open);
      if (u_rrc.act_vld && sched_anchored) assert (u_rrc.act_kind == 2'd0);
      if (u_rrc.draw_done) assert (u_rrc.draw_req && u_rrc.draw_value < u_rrc.draw_count);
      if (u_rrc.draw_err) assert (u_rrc.draw_done);
`endif
    end
  end

`ifdef NPL_FREE_SCHED
  // Scheduler outputs are cut to free values in this task. Task sched_out proves on the
  // scheduler alone that its hand-over keeps to these rules.
  wire  sched_hold = srst || u_rrc.abort_cause || host_cmd[CMD_TX_ARM] || host_cmd[CMD_RX_ARM];
  logic go_allowed;
  logic [10:0] free_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_allowed <= 1'b0;
      free_last <= '0;
    end else begin
      go_allowed <= !u_rrc.seq_busy && !sched_hold && !u_rrc.sch_go;
      free_last <= {1'b0, fifo_free};
    end
  end

  always_comb begin
    if (rst_n && u_rrc.sch_go) begin
      assume (go_allowed && free_last >= {3'd0, u_rrc.sch_reserve});
      assume (u_rrc.sch_kind == KIND_TX && u_rrc.sch_reserve == SCHED_TX_RESERVE ||
              u_rrc.sch_kind == KIND_RX && u_rrc.sch_reserve == SCHED_RX_RESERVE ||
              u_rrc.sch_kind == KIND_REC && (u_rrc.sch_rtype == TYPE_ERR && u_rrc.sch_reserve == ERR_RESERVE ||
              u_rrc.sch_rtype == TYPE_SKIP && u_rrc.sch_reserve == SKIP_RESERVE ||
              (u_rrc.sch_rtype == TYPE_RX || u_rrc.sch_rtype == TYPE_TX) &&
              u_rrc.sch_status == ST_SLOT_MISSED && u_rrc.sch_reserve == MISS_RESERVE));
    end
  end
`endif

  // scheduled initiator transmissions and scheduled receives, for the covers
  logic [511:0] sess_run;
  logic [  2:0] sts_sess_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_run <= '0;
      host_recent <= '0;
      sts_sess_q <= '0;
    end else begin
      if (host_cmd[CMD_SESS_START]) sess_run <= sess_cfg;
      host_recent <= {host_recent[2:0], host_cmd[CMD_TX_ARM] || host_cmd[CMD_RX_ARM]};
      if (rrc_sts_arm) sts_sess_q <= rrc_sts_sess;
    end
  end

  function automatic logic [31:0] word_of(input logic [511:0] table_bits, input logic s, input int w);
    return table_bits[{s, 8'd0}+w*32+:32];
  endfunction

  wire        tx_sess = rrc_sts_arm ? rrc_sts_sess[0] : sts_sess_q[0];
  wire [31:0] tx_ctrl = word_of(sess_run, tx_sess, 0);
  wire        tx_scheduled_initiator = host_recent == '0 && tx_ctrl[0] && !tx_ctrl[1];

  // one SESS_START, so the copy above is the table the scheduler runs from
  logic started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (host_cmd[CMD_SESS_START]) started <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      if (started) assume (!host_cmd[CMD_SESS_START]);
    end
  end

`ifdef NPL_FREE_SCHED
  // operations of both origins are reachable under the hand-over rules (task rec_reach)
  always_comb begin
    cover (rst_n && rrc_fifo_rel && op_rx && op_rx_records == 4'd1 && !op_rx_host);
    cover (rst_n && rrc_fifo_rel && op_rx && op_rx_records == 4'd1 && op_rx_host);
    cover (rst_n && rrc_tx_arm && sched_op_q);
    cover (rst_n && rx_missed);
  end
`else
  // scheduled operations are reachable within the depth (task reach)
  always_comb begin
    cover (rst_n && rrc_tx_arm && tx_scheduled_initiator);
    cover (rst_n && rx_header && !op_rx_host);
  end
`endif

endmodule
