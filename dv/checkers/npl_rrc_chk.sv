module npl_rrc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rrc_rx_on,
    input logic        rrc_rx_arm,
    input logic        rrc_tx_arm,
    input logic        rrc_abort,
    input logic        rrc_fifo_rsv,
    input logic [ 7:0] rrc_fifo_rsv_words,
    input logic        rrc_fifo_rel,
    input logic [ 7:0] rrc_fifo_rel_words,
    input logic        rrc_rec_push,
    input logic [31:0] rrc_rec_data,
    input logic        rrc_overrun,
    input logic        rrc_busy,
    input logic        arm_go,
    input logic        sch_go,
    input logic        seq_busy,
    input logic        seq_wait,
    input logic        rng_done,
    input logic        act_vld,
    input logic        rrc_sess_run,
    input logic [31:0] hif_sfd_tbl,
    input logic [ 4:0] frm_nsfd,
    input logic [ 1:0] act_kind,
    input logic        anchor_vld,
    input logic        seq_sched,
    input logic [ 1:0] sch_kind,
    input logic        sch_role,
    input logic [ 7:0] sch_msg,
    input logic        draw_req,
    input logic        draw_done,
    input logic        draw_err,
    input logic [ 4:0] draw_value,
    input logic [ 4:0] draw_count,
    input logic        rrc_trim_take
);

  localparam logic [7:0] RX_RESERVE = 8'd39;
  localparam logic [7:0] TX_RESERVE = 8'd3;
  localparam logic [7:0] RANGE_RESERVE = 8'd8;
  localparam logic [3:0] TYPE_RX = 4'd1;
  localparam logic [3:0] TYPE_TX = 4'd2;
  localparam logic [3:0] TYPE_RANGE = 4'd3;

  // operation bookkeeping
  logic       op_open;
  logic [7:0] op_words;
  logic [7:0] op_pushed;
  logic [3:0] op_records;
  logic       op_rx;
  logic       op_tx;
  logic       op_range;
  logic [7:0] words_left;
  logic       header_now;

  assign header_now = rrc_rec_push && (words_left == 8'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open <= 1'b0;
      op_words <= 8'd0;
      op_pushed <= 8'd0;
      op_records <= 4'd0;
      op_rx <= 1'b0;
      op_tx <= 1'b0;
      op_range <= 1'b0;
      words_left <= 8'd0;
    end else begin
      if (rrc_fifo_rel) begin
        op_open <= 1'b0;
      end
      if (rrc_fifo_rsv) begin
        op_open <= 1'b1;
        op_words <= rrc_fifo_rsv_words;
        op_pushed <= 8'd0;
        op_records <= 4'd0;
        op_rx <= (rrc_fifo_rsv_words == RX_RESERVE) ||
            (rrc_fifo_rsv_words == RX_RESERVE + RANGE_RESERVE);
        op_tx <= (rrc_fifo_rsv_words == TX_RESERVE) ||
            (rrc_fifo_rsv_words == TX_RESERVE + RANGE_RESERVE);
        op_range <= 1'b0;
      end
      if (rrc_rec_push) begin
        op_pushed  <= op_pushed + 8'd1;
        words_left <= header_now ? rrc_rec_data[7:0] : words_left - 8'd1;
        if (header_now) begin
          op_records <= op_records + 4'd1;
          if (rrc_rec_data[31:28] == TYPE_RANGE) begin
            op_range <= 1'b1;
          end
        end
      end
    end
  end

  // radio stops after an abort
  a_abort_rx_off :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_abort |-> ##[0:2] !rrc_rx_on)
  else $error("%m: receiver still on two cycles after rrc_abort");

  a_abort_no_arm :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_abort |-> !rrc_rx_arm && !rrc_tx_arm)
  else $error("%m: radio armed in an abort cycle");

  // one operation at a time
  a_no_arm_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_fifo_rsv |-> !op_open || rrc_fifo_rel)
  else $error("%m: operation armed while another holds a reservation");

  a_radio_arm_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (rrc_rx_arm || rrc_tx_arm) |->
      op_open || rrc_fifo_rsv)
  else $error("%m: radio armed without a reservation");

  a_rx_on_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_rx_on |-> op_open && op_rx)
  else $error("%m: receiver on outside a receive operation");

  a_busy_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_busy |-> op_open || rrc_fifo_rsv)
  else $error("%m: busy without a reservation");

  a_overrun_no_rsv :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_overrun |-> !rrc_fifo_rsv)
  else $error("%m: overrun and reservation together");

  // reservation accounting
  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_rec_push |-> op_open && !rrc_fifo_rsv)
  else $error("%m: record word pushed outside a reservation");

  a_push_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_rec_push |-> op_pushed < op_words)
  else $error("%m: more words pushed than reserved");

  a_release_words :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_fifo_rel |-> op_open &&
      rrc_fifo_rel_words == op_words - op_pushed)
  else
    $error(
        "%m: release of %0d words, %0d reserved and %0d pushed",
        rrc_fifo_rel_words,
        op_words,
        op_pushed
    );

  a_release_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_fifo_rel |-> words_left == 8'd0 &&
      !rrc_rec_push)
  else $error("%m: reservation released inside a record");

  // exactly one record per operation, and at most one RANGE record after it
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_fifo_rel |->
      op_records == 4'd1 || (op_records == 4'd2 && op_range))
  else $error("%m: operation ended with %0d records", op_records);

  a_second_header :
  assert property (@(posedge clk) disable iff (!rst_n) header_now |->
      op_records == 4'd0 || (op_records == 4'd1 && rrc_rec_data[31:28] == TYPE_RANGE && !op_range))
  else $error("%m: second record in one operation");

  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n) header_now && op_records == 4'd0 &&
      (op_rx || op_tx) |-> (rrc_rec_data[31:28] == (op_rx ? TYPE_RX : TYPE_TX)))
  else $error("%m: record type %0d does not match the operation", rrc_rec_data[31:28]);

  // hand-over of scheduled operations and the RANGE decision
  a_sched_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sch_go |-> !seq_busy && !arm_go)
  else $error("%m: scheduled operation handed over while the sequencer is taken");

  a_range_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rng_done |-> seq_wait)
  else $error("%m: RANGE decision outside the wait for it");

  a_range_with_action :
  assert property (@(posedge clk) disable iff (!rst_n) rng_done |-> act_vld)
  else $error("%m: RANGE decision without a scheduler action");

  a_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wait |-> seq_busy)
  else $error("%m: sequencer waits for a RANGE decision while idle");

  // an arm with an SFD table that does not end in -1 ends in CFG_ERR
  localparam logic [3:0] ST_ABORTED = 4'd5;
  localparam logic [3:0] ST_CFG_ERR = 4'd11;
  localparam logic [3:0] ST_SLOT_MISSED = 4'd13;

  logic [3:0] sfd_last_index;
  logic [3:0] header_status;
  logic       sfd_last_bad;

  assign sfd_last_index = frm_nsfd[3:0] - 4'd1;
  assign sfd_last_bad = hif_sfd_tbl[2*sfd_last_index+:2] != 2'b11;
  assign header_status = rrc_rec_data[27:24];

  a_sfd_table_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   header_now && (rrc_rec_data[31:28] == TYPE_RX || rrc_rec_data[31:28] == TYPE_TX)
                   && sfd_last_bad
                   |-> header_status == ST_CFG_ERR || header_status == ST_ABORTED
                       || header_status == ST_SLOT_MISSED)
  else $error("%m: record status %0d with an SFD table that does not end in -1", header_status);

  // the lock level covers every scheduled hand-over
  a_handover_locked :
  assert property (@(posedge clk) disable iff (!rst_n) sch_go |-> rrc_sess_run)
  else $error("%m: scheduled operation handed over with no session running");

  // sequencer, exchange and draw handshakes that the scheduler's slot proof assumes
  localparam logic [1:0] OPK_RX = 2'd1;
  localparam logic [1:0] ACT_NEXT = 2'd0;
  localparam logic [7:0] MSG_POLL = 8'd1;

  logic sched_open;
  logic sched_anchored;
  logic anchor_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_open <= 1'b0;
      sched_anchored <= 1'b0;
      anchor_allowed <= 1'b0;
    end else begin
      if (sch_go) sched_open <= 1'b1;
      else if (act_vld) sched_open <= 1'b0;
      if (sch_go) begin
        sched_anchored <= 1'b0;
        anchor_allowed <= sch_kind == OPK_RX && sch_role && sch_msg == MSG_POLL;
      end else if (anchor_vld) begin
        sched_anchored <= 1'b1;
        anchor_allowed <= 1'b0;
      end
    end
  end

  a_go_held :
  assert property (@(posedge clk) disable iff (!rst_n) sch_go |=> seq_busy && seq_sched)
  else $error("%m: sequencer not holding a scheduled operation after its hand-over");

  a_act_held :
  assert property (@(posedge clk) disable iff (!rst_n) act_vld |-> seq_busy && seq_sched && sched_open)
  else $error("%m: outcome without a scheduled operation that still owes one");

  a_act_after_anchor :
  assert property (@(posedge clk) disable iff (!rst_n) act_vld && sched_anchored |-> act_kind == ACT_NEXT)
  else $error("%m: outcome %0d after an anchor", act_kind);

  a_anchor_poll :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_vld |->
      seq_busy && seq_sched && sched_open && anchor_allowed && !act_vld)
  else $error("%m: anchor outside a responder's POLL receive");

  a_draw_done :
  assert property (@(posedge clk) disable iff (!rst_n) draw_done |-> draw_req && draw_value < draw_count)
  else $error("%m: draw result %0d without a request or not below %0d", draw_value, draw_count);

  a_draw_err :
  assert property (@(posedge clk) disable iff (!rst_n) draw_err |-> draw_done)
  else $error("%m: draw error without a result");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rrc_rx_on, rrc_abort, rrc_fifo_rsv, rrc_fifo_rel, rrc_rec_push, rrc_busy, rrc_sess_run}
  ))
  else $error("%m: control output unknown");


  // crystal trim only from a scheduled RX record with status OK, STS_CHK PASS and a full fit
  logic [7:0] record_word;
  logic [3:0] record_type;
  logic [3:0] record_status;
  logic       record_fit_full;
  logic [3:0] record_sources;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_word <= 8'd0;
      record_type <= 4'd0;
      record_status <= 4'd0;
      record_fit_full <= 1'b0;
      record_sources <= 4'd0;
    end else if (rrc_rec_push) begin
      record_word <= header_now ? 8'd1 : record_word + 8'd1;
      if (header_now) begin
        record_type <= rrc_rec_data[31:28];
        record_status <= rrc_rec_data[27:24];
        record_fit_full <= 1'b0;
        record_sources <= 4'd0;
      end
      if (!header_now && record_word == 8'd2) record_fit_full <= rrc_rec_data[14];
      if (!header_now && record_word == 8'd3) record_sources <= rrc_rec_data[31:28];
    end
  end

  a_trim_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrc_trim_take |-> seq_sched && record_type == TYPE_RX && record_status == 4'd0 && record_fit_full &&
      record_sources == 4'b1001 && rrc_rec_push && words_left == 8'd1)
  else $error("%m: crystal trim from a record that does not qualify");

  a_trim_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_trim_take |=> !rrc_trim_take)
  else $error("%m: crystal-trim strobe longer than a cycle");

endmodule

bind npl_rrc npl_rrc_chk u_rrc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rrc_rx_on         (rrc_rx_on),
    .rrc_rx_arm        (rrc_rx_arm),
    .rrc_tx_arm        (rrc_tx_arm),
    .rrc_abort         (rrc_abort),
    .rrc_fifo_rsv      (rrc_fifo_rsv),
    .rrc_fifo_rsv_words(rrc_fifo_rsv_words),
    .rrc_fifo_rel      (rrc_fifo_rel),
    .rrc_fifo_rel_words(rrc_fifo_rel_words),
    .rrc_rec_push      (rrc_rec_push),
    .rrc_rec_data      (rrc_rec_data),
    .rrc_overrun       (rrc_overrun),
    .rrc_busy          (rrc_busy),
    .arm_go            (arm_go),
    .sch_go            (sch_go),
    .seq_busy          (seq_busy),
    .seq_wait          (seq_wait),
    .rng_done          (rng_done),
    .act_vld           (act_vld),
    .rrc_sess_run      (rrc_sess_run),
    .hif_sfd_tbl       (hif_sfd_tbl),
    .frm_nsfd          (hif_cfg_frm[28:24]),
    .act_kind          (act_kind),
    .anchor_vld        (anchor_vld),
    .seq_sched         (seq_sched),
    .sch_kind          (sch_kind),
    .sch_role          (sch_role),
    .sch_msg           (sch_msg),
    .draw_req          (draw_req),
    .draw_done         (draw_done),
    .draw_err          (draw_err),
    .draw_value        (draw_value),
    .draw_count        (draw_count),
    .rrc_trim_take     (rrc_trim_take)
);

// ranging invariants: every armed receive ends in exactly one RX record, transmissions
// never overlap, and a scheduled initiator transmission has its RMARKER REPLY ticks after
// the start of a slot of its own session
module npl_rrc_rng_chk #(
    parameter SESSIONS = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    srst,
    input logic [             7:0] hif_cmd,
    input logic [SESSIONS*256-1:0] hif_sess_cfg,
    input logic                    rrc_rx_on,
    input logic                    rrc_rx_arm,
    input logic                    rrc_tx_arm,
    input logic [            39:0] rrc_tx_time,
    input logic                    rrc_sts_arm,
    input logic [             2:0] rrc_sts_sess,
    input logic                    rrc_abort,
    input logic                    tx_done,
    input logic                    tx_late,
    input logic                    rrc_fifo_rsv,
    input logic [             7:0] rrc_fifo_rsv_words,
    input logic                    rrc_fifo_rel,
    input logic                    rrc_rec_push,
    input logic [            31:0] rrc_rec_data
);

  localparam logic [7:0] RX_RESERVE = 8'd39;
  localparam logic [3:0] TYPE_RX = 4'd1;
  localparam logic [3:0] ST_SLOT_MISSED = 4'd13;
  localparam int CMD_TX_ARM = 3;
  localparam int CMD_RX_ARM = 4;
  localparam int CMD_SESS_START = 7;

  logic       op_open;
  logic       op_rx;
  logic       op_host;
  logic [3:0] op_rx_records;
  logic [7:0] words_left;
  logic       tx_live;
  logic       host_arm_q;
  logic       header_now;
  logic       rx_header;

  assign header_now = rrc_rec_push && (words_left == 8'd0);
  assign rx_header  = header_now && (rrc_rec_data[31:28] == TYPE_RX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open <= 1'b0;
      op_rx <= 1'b0;
      op_host <= 1'b0;
      op_rx_records <= '0;
      words_left <= '0;
      tx_live <= 1'b0;
      host_arm_q <= 1'b0;
    end else begin
      host_arm_q <= hif_cmd[CMD_TX_ARM] || hif_cmd[CMD_RX_ARM];
      if (rrc_fifo_rel) op_open <= 1'b0;
      if (rrc_fifo_rsv) begin
        op_open <= 1'b1;
        op_rx <= rrc_fifo_rsv_words >= RX_RESERVE;
        op_host <= host_arm_q;
        op_rx_records <= '0;
      end else if (rx_header && op_rx && op_rx_records != 4'hF) begin
        op_rx_records <= op_rx_records + 4'd1;
      end
      if (rrc_rec_push) words_left <= header_now ? rrc_rec_data[7:0] : words_left - 8'd1;
      if (rrc_tx_arm) tx_live <= 1'b1;
      else if (tx_done || tx_late || rrc_abort || srst) tx_live <= 1'b0;
    end
  end

  // slot grid of the session of a scheduled initiator transmission
  function automatic logic [31:0] sess_word(input logic [SESSIONS*256-1:0] table_bits, input int s,
                                            input int w);
    return table_bits[s*256+w*32+:32];
  endfunction

  function automatic logic on_initiator_grid(input logic [SESSIONS*256-1:0] table_bits, input int s,
                                             input logic [39:0] rmarker);
    logic [39:0] blk_start;
    logic [63:0] blk_ticks;
    logic [63:0] slot_ticks;
    logic [39:0] delta;
    logic [63:0] offset;
    logic [63:0] slots;
    blk_start  = {sess_word(table_bits, s, 2)[7:0], sess_word(table_bits, s, 1)};
    blk_ticks  = 64'(sess_word(table_bits, s, 3)) << 10;
    slot_ticks = 64'(sess_word(table_bits, s, 4)[23:0]) << 10;
    slots      = 64'(sess_word(table_bits, s, 2)[12:8]) * 64'(sess_word(table_bits, s, 2)[19:16]);
    if (blk_ticks == 0 || slot_ticks == 0) return 1'b0;
    // the transmitter drops the 7 sub-chip bits, so the grid point is matched to the chip
    delta  = {rmarker[39:7], 7'd0} - blk_start - 40'(sess_word(table_bits, s, 5)) + 40'd127;
    offset = 64'(delta) % blk_ticks;
    return (offset % slot_ticks < 64'd128) && (offset / slot_ticks < slots);
  endfunction

  // the scheduler works from the table as it was at SESS_START
  logic [SESSIONS*256-1:0] sess_copy;
  logic [2:0] tx_sess;
  logic       tx_sched_initiator;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_sess <= '0;
      sess_copy <= '0;
    end else begin
      if (rrc_sts_arm) tx_sess <= rrc_sts_sess;
      if (hif_cmd[CMD_SESS_START]) sess_copy <= hif_sess_cfg;
    end
  end

  logic [2:0] arm_sess;
  assign arm_sess = rrc_sts_arm ? rrc_sts_sess : tx_sess;

  always_comb begin
    tx_sched_initiator = op_open && !op_host && (int'(arm_sess) < SESSIONS)
        && sess_word(sess_copy, int'(arm_sess), 0)[0] && !sess_word(sess_copy, int'(arm_sess), 0)[1];
  end

  a_rng_rx_one_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrc_fifo_rel |-> op_open && (op_rx_records == (op_rx ? 4'd1 : 4'd0)))
  else $error("%m: operation ended with %0d RX records", op_rx_records);

  // a slot that the sequencer missed is reported as an RX record of its own, header only
  a_rng_rx_header_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_header |-> op_open && !rrc_fifo_rsv &&
      (op_rx ? op_rx_records == 4'd0 : rrc_rec_data[27:24] == ST_SLOT_MISSED))
  else $error("%m: RX record outside a receive, or a second one");

  a_rng_rx_on_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (rrc_rx_arm || rrc_rx_on) |-> op_open && op_rx)
  else $error("%m: receiver on outside a receive operation");

  a_rng_tx_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_tx_arm |-> !tx_live && !rrc_rx_on && !rrc_rx_arm)
  else $error("%m: transmission armed while another runs or the receiver is on");

  a_rng_tx_rx_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tx_live |-> !rrc_rx_on && !rrc_rx_arm)
  else $error("%m: receiver on during a transmission");

  a_rng_tx_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrc_tx_arm && tx_sched_initiator |-> on_initiator_grid(sess_copy, int'(arm_sess), rrc_tx_time))
  else $error("%m: scheduled transmission at %h is off its session's slot grid", rrc_tx_time);

endmodule

bind npl_rrc npl_rrc_rng_chk #(
    .SESSIONS(SESSIONS)
) u_rrc_rng_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .srst              (srst),
    .hif_cmd           (hif_cmd),
    .hif_sess_cfg      (hif_sess_cfg),
    .rrc_rx_on         (rrc_rx_on),
    .rrc_rx_arm        (rrc_rx_arm),
    .rrc_tx_arm        (rrc_tx_arm),
    .rrc_tx_time       (rrc_tx_time),
    .rrc_sts_arm       (rrc_sts_arm),
    .rrc_sts_sess      (rrc_sts_sess),
    .rrc_abort         (rrc_abort),
    .tx_done           (tx_done),
    .tx_late           (tx_late),
    .rrc_fifo_rsv      (rrc_fifo_rsv),
    .rrc_fifo_rsv_words(rrc_fifo_rsv_words),
    .rrc_fifo_rel      (rrc_fifo_rel),
    .rrc_rec_push      (rrc_rec_push),
    .rrc_rec_data      (rrc_rec_data)
);

// every transmission that the scheduler hands over lies inside its own slot, on the
// session's grid as SESS_START sets it and every anchor moves it
module npl_rrc_slot_chk #(
    parameter SESSIONS = 8,
    parameter CIR_TAPS = 1016
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [SESSIONS*256-1:0] sess_cfg,
    input logic [           255:0] frm_cfg,
    input logic                    stale,
    input logic                    anchor_vld,
    input logic [            39:0] anchor_ts,
    input logic                    op_go,
    input logic [             1:0] op_kind,
    input logic [             2:0] op_sess,
    input logic [            31:0] op_blk,
    input logic [             4:0] op_round,
    input logic [             3:0] op_slot,
    input logic [             7:0] op_msg,
    input logic [            39:0] op_tx_time
);

  localparam logic [1:0] OPK_TX = 2'd0;
  localparam logic [7:0] MSG_POLL = 8'd1;
  localparam logic [7:0] MSG_RESP = 8'd2;
  localparam logic [7:0] MSG_FINAL = 8'd3;
  localparam int STS_PULSES = CIR_TAPS / 8;

  logic [SESSIONS*256-1:0] sess_copy;
  logic [            39:0] shift   [SESSIONS];

  function automatic logic [31:0] sess_word(input int s, input int w);
    return sess_copy[s*256+w*32+:32];
  endfunction

  function automatic logic [39:0] slot_begin(input int s, input logic [31:0] blk, input logic [4:0] round,
                                             input logic [3:0] slot);
    logic [63:0] blk_start;
    logic [63:0] blk_ticks;
    logic [63:0] slot_ticks;
    logic [63:0] slots;
    logic [31:0] blocks;
    blk_start = 64'({sess_word(s, 2)[7:0], sess_word(s, 1)});
    blk_ticks = 64'(sess_word(s, 3)) << 10;
    slot_ticks = 64'(sess_word(s, 4)[23:0]) << 10;
    slots = 64'(sess_word(s, 2)[19:16]);
    blocks = blk - 32'(sess_word(s, 7)[31:16]);
    return 40'(blk_start + 64'(blocks) * blk_ticks + (64'(round) * slots + 64'(slot)) * slot_ticks + 64'(shift[s]));
  endfunction

  // frame lengths from the frame format
  logic [39:0] lead;
  logic [39:0] tail;
  always_comb begin
    logic [63:0] symbol_chips;
    logic [63:0] bytes;
    symbol_chips = 64'(frm_cfg[6:0]) << frm_cfg[10:8];
    bytes = op_msg == MSG_POLL ? 64'd4 : op_msg == MSG_RESP ? 64'd8 : op_msg == MSG_FINAL ? 64'd24 : 64'd16;
    lead = 40'((64'(frm_cfg[23:16]) + 64'(frm_cfg[28:24])) * symbol_chips * 64'd128);
    tail = 40'(((64'(frm_cfg[38:32]) + 64'd1) * 64'(STS_PULSES) + 64'd16 * (64'd88 + 64'd16 * bytes)) * 64'd1024);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_copy <= '0;
      for (int s = 0; s < SESSIONS; s++) shift[s] <= '0;
    end else if (start) begin
      sess_copy <= sess_cfg;
      for (int s = 0; s < SESSIONS; s++) shift[s] <= '0;
    end else if (anchor_vld && !stale) begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (int'(op_sess) == s) begin
          shift[s] <= shift[s] + anchor_ts - 40'(sess_word(s, 5)) - slot_begin(s, op_blk, op_round, 4'd0);
        end
      end
    end
  end

  // the state drawn at random can break a property before the testbench drives the reset
  logic armed;
  initial begin
    armed = 1'b0;
    do @(posedge clk); while (rst_n !== 1'b0);
    armed = 1'b1;
  end

  logic [39:0] go_begin;
  logic [39:0] go_len;
  logic [39:0] after_begin;
  logic [39:0] before_end;
  always_comb begin
    go_begin = (int'(op_sess) < SESSIONS) ? slot_begin(int'(op_sess), op_blk, op_round, op_slot) : '0;
    go_len = (int'(op_sess) < SESSIONS) ? {6'd0, sess_word(int'(op_sess), 4)[23:0], 10'd0} : '0;
    after_begin = op_tx_time - lead - go_begin;
    before_end = go_begin + go_len - (op_tx_time + tail);
  end

  a_slot_tx_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      op_go && op_kind == OPK_TX |-> int'(op_sess) < SESSIONS && !after_begin[39] && !before_end[39])
  else
    $error(
        "%m: transmission of session %0d from %h to %h leaves slot %0d of round %0d of block %0d at %h",
        op_sess,
        op_tx_time - lead,
        op_tx_time + tail,
        op_slot,
        op_round,
        op_blk,
        go_begin
    );

endmodule

bind npl_rrc_sched npl_rrc_slot_chk #(
    .SESSIONS(SESSIONS),
    .CIR_TAPS(CIR_TAPS)
) u_slot_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .sess_cfg  (sess_cfg),
    .frm_cfg   (frm_cfg),
    .stale     (stale_q),
    .anchor_vld(anchor_vld),
    .anchor_ts (anchor_ts),
    .op_go     (op_go),
    .op_kind   (op_kind),
    .op_sess   (op_sess),
    .op_blk    (op_blk),
    .op_round  (op_round),
    .op_slot   (op_slot),
    .op_msg    (op_msg),
    .op_tx_time(op_tx_time)
);
