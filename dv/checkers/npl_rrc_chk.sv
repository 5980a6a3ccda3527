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
    input logic        act_vld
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

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rrc_rx_on, rrc_abort, rrc_fifo_rsv, rrc_fifo_rel, rrc_rec_push, rrc_busy}
  ))
  else $error("%m: control output unknown");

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
    .act_vld           (act_vld)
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
      end else if (rx_header && op_rx_records != 4'hF) begin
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

  a_rng_rx_header_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_header |-> op_open && op_rx && (op_rx_records == 4'd0))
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
