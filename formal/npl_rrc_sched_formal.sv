// scheduler with an abstract sequencer, exchange and AES client
module npl_rrc_sched_formal (
    input logic         clk,
    input logic         host_start,
    input logic [  1:0] host_stop,
    input logic         host_hold,
    input logic [511:0] sess_cfg,
    input logic [255:0] frm_cfg,
    input logic [  9:0] tx_margin,
    input logic [ 10:0] fifo_free,
    input logic [ 39:0] systime_init,
    input logic [ 29:0] time_step,
    input logic         seq_busy,
    input logic         seq_sched,
    input logic         act_vld,
    input logic [  1:0] act_kind,
    input logic         anchor_vld,
    input logic [ 39:0] anchor_ts,
    input logic         draw_done,
    input logic         draw_err,
    input logic [  4:0] draw_value
);

  localparam int SESSIONS = 2;
  localparam int STS_PULSES = 127;
  localparam logic [1:0] OPK_TX = 2'd0;
  localparam logic [1:0] OPK_RX = 2'd1;
  localparam logic [7:0] MSG_POLL = 8'd1;
  localparam logic [7:0] MSG_RESP = 8'd2;
  localparam logic [7:0] MSG_FINAL = 8'd3;

  // K 127, L 4, 16 preamble and 8 SFD symbols, one STS symbol: lead 1524 cycles, FINAL
  // tail 7806 cycles
  localparam logic [38:0] FRAME_FIXED = {7'd1, 3'd0, 5'd8, 8'd16, 5'd0, 3'd2, 1'b0, 7'd127};
  localparam logic [15:0] MARGIN_FIXED = 16'd32;
  localparam logic [31:0] REPLY_FIXED = 32'd2268 * 32'd1024;
  localparam logic [23:0] SLOT_LEN_FIXED = 24'd10156;
  localparam logic [31:0] BLK_LEN_FIXED = 32'd102560;

  // reset for the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Time advances by any whole number of cycles a step, so that the later slots of a
  // round are reached within the depth. The property does not depend on the time of
  // the hand-over, only on the planned times.
  logic [39:0] systime;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) systime <= {systime_init[39:10], 10'd0};
    else systime <= systime + {time_step, 10'd0};
  end

  wire [  1:0] plan_vld;
  wire [ 79:0] plan_arm;
  wire         pick_vld;
  wire [  2:0] pick_index;
  wire [ 39:0] pick_time;
  wire         op_go;
  wire [  1:0] op_kind;
  wire [  2:0] op_sess;
  wire [  7:0] op_reserve;
  wire [ 39:0] op_tx_time;
  wire [ 39:0] op_rx_time;
  wire [ 31:0] op_timeout;
  wire [ 31:0] op_ctr;
  wire         op_bound;
  wire [ 31:0] op_blk;
  wire [  3:0] op_status;
  wire [  3:0] op_rtype;
  wire [ 31:0] op_info;
  wire [  7:0] op_msg;
  wire         op_role;
  wire         op_report;
  wire         op_retry_ok;
  wire [  3:0] op_attempt;
  wire [  4:0] op_round;
  wire [ 39:0] op_final_time;
  wire [  7:0] op_ident;
  wire [ 31:0] op_resp_id;
  wire         overrun;
  wire         draw_req;
  wire [  2:0] draw_sess;
  wire [127:0] draw_block;
  wire [  4:0] draw_count;
  wire [  1:0] draw_kind;
  wire [  3:0] op_slot;
  wire [  3:0] op_cprime;

  // the operation held by the abstract sequencer
  logic       held;
  logic       held_sched;
  logic [2:0] held_sess;
  logic       held_anchor_ok;
  logic       held_act_done;

  npl_rrc_sched #(
      .SESSIONS(SESSIONS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .systime      (systime),
      .start        (host_start),
      .stop         (host_stop),
      .hold         (host_hold),
      .sess_cfg     (sess_cfg),
      .frm_cfg      (frm_cfg),
      .tx_margin    (tx_margin),
      .fifo_free    (fifo_free),
      .seq_busy     (seq_busy),
      .seq_sess     (held_sess),
      .seq_sched    (seq_sched),
      .act_vld      (act_vld),
      .act_kind     (act_kind),
      .anchor_vld   (anchor_vld),
      .anchor_ts    (anchor_ts),
      .draw_done    (draw_done),
      .draw_err     (draw_err),
      .draw_value   (draw_value),
      .pick_vld     (pick_vld),
      .pick_index   (pick_index),
      .pick_time    (pick_time),
      .plan_vld     (plan_vld),
      .plan_arm     (plan_arm),
      .op_go        (op_go),
      .op_kind      (op_kind),
      .op_sess      (op_sess),
      .op_reserve   (op_reserve),
      .op_tx_time   (op_tx_time),
      .op_rx_time   (op_rx_time),
      .op_timeout   (op_timeout),
      .op_ctr       (op_ctr),
      .op_bound     (op_bound),
      .op_blk       (op_blk),
      .op_status    (op_status),
      .op_rtype     (op_rtype),
      .op_info      (op_info),
      .op_msg       (op_msg),
      .op_role      (op_role),
      .op_report    (op_report),
      .op_retry_ok  (op_retry_ok),
      .op_attempt   (op_attempt),
      .op_round     (op_round),
      .op_final_time(op_final_time),
      .op_ident     (op_ident),
      .op_resp_id   (op_resp_id),
      .overrun      (overrun),
      .draw_req     (draw_req),
      .draw_sess    (draw_sess),
      .draw_block   (draw_block),
      .draw_count   (draw_count),
      .draw_kind    (draw_kind),
      .op_slot      (op_slot),
      .op_cprime    (op_cprime)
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

  // sequencer: busy from the cycle after an operation is handed over, with one outcome
  // for a scheduled operation and an anchor only for an accepted responder POLL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_sched <= 1'b0;
      held_sess <= '0;
      held_anchor_ok <= 1'b0;
      held_act_done <= 1'b0;
    end else begin
      if (op_go) begin
        held <= 1'b1;
        held_sched <= 1'b1;
        held_sess <= op_sess;
        held_anchor_ok <= op_kind == OPK_RX && op_role && op_msg == MSG_POLL;
        held_act_done <= 1'b0;
      end else if (!seq_busy) begin
        held <= 1'b0;
      end
      if (anchor_vld) held_anchor_ok <= 1'b0;
      if (act_vld) held_act_done <= 1'b1;
    end
  end

  logic start_seen;
  logic go_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
      go_last <= 1'b0;
    end else begin
      if (host_start) start_seen <= 1'b1;
      go_last <= op_go;
    end
  end

  logic [511:0] sess_cfg_q;
  logic [255:0] frm_cfg_q;
  always_ff @(posedge clk) begin
    sess_cfg_q <= sess_cfg;
    frm_cfg_q <= frm_cfg;
  end

  always_comb begin
    if (rst_n) begin
      // one SESS_START, the table and frame format fixed, no session stopped
      if (start_seen) assume (!host_start);
      assume (host_stop == '0);
      assume (sess_cfg == sess_cfg_q && frm_cfg == frm_cfg_q);
      if (go_last) assume (seq_busy && seq_sched);
      if (!held) assume (!seq_busy);
      if (held && held_sched) assume (seq_sched);
      if (!held) assume (!seq_sched);
      if (act_vld) assume (held && held_sched && !held_act_done && seq_busy);
      if (anchor_vld) assume (held && held_anchor_ok && !held_act_done && !act_vld);
      if (draw_done) assume (draw_req && draw_value < draw_count);
      // The frame format and the lengths of each session are fixed, because the solver
      // does not finish with free lengths. Block start and index, role, enables, retry
      // limit and drift shift stay free, and so do the system time and every event.
      assume (frm_cfg[38:0] == FRAME_FIXED);
      for (int s = 0; s < SESSIONS; s++) begin
        assume (word_of(sess_cfg, s[0], 2)[27:8] == 20'h2_05_02);
        assume (word_of(sess_cfg, s[0], 3) == BLK_LEN_FIXED);
        assume (word_of(sess_cfg, s[0], 4)[23:0] == SLOT_LEN_FIXED);
        assume (word_of(sess_cfg, s[0], 5) == REPLY_FIXED);
        assume (word_of(sess_cfg, s[0], 7)[15:0] == MARGIN_FIXED);
      end
      // each block takes a planner pass of at least 12 cycles, so the depth stays inside
      // the first eight blocks
      if (op_go) assume (op_blk[15:0] - word_of(sess_cfg, op_sess[0], 7)[31:16] < 16'd8);
      if (!draw_done) assume (!draw_err);
    end
  end

  // reference slot grid of each session: block start, the shift of the last anchor
  function automatic logic [31:0] word_of(input logic [511:0] table_bits, input logic s, input int w);
    return table_bits[{s, 8'd0}+w*32+:32];
  endfunction

  logic [39:0] shift_q[SESSIONS];
  logic [39:0] anchor_slot_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q[0] <= '0;
      shift_q[1] <= '0;
      anchor_slot_q <= '0;
    end else begin
      if (op_go) anchor_slot_q <= slot_start(op_sess[0], op_blk, op_round, op_slot);
      if (anchor_vld) begin
        shift_q[held_sess[0]] <= shift_q[held_sess[0]] + (anchor_ts - {8'd0, word_of(sess_cfg, held_sess[0], 5)}) -
            anchor_slot_q;
      end
    end
  end

  function automatic logic [39:0] slot_start(input logic s, input logic [31:0] blk, input logic [4:0] round,
                                             input logic [3:0] slot);
    logic [31:0] hi;
    logic [39:0] base;
    logic [39:0] blk_ticks;
    logic [39:0] slot_ticks;
    logic [2:0] blocks;
    logic [8:0] slots;
    hi = word_of(sess_cfg, s, 2);
    base = {hi[7:0], word_of(sess_cfg, s, 1)};
    blk_ticks = {word_of(sess_cfg, s, 3)[29:0], 10'd0};
    slot_ticks = {6'd0, word_of(sess_cfg, s, 4)[23:0], 10'd0};
    blocks = 3'(blk[15:0] - word_of(sess_cfg, s, 7)[31:16]);
    slots = 9'(round) * 9'(hi[19:16]) + 9'(slot);
    return base + shift_q[s] + 40'(blocks) * blk_ticks + 40'(slots) * slot_ticks;
  endfunction

  // The lead and the STS part of the tail are taken from the scheduler, whose formula
  // the unit tests check, because proving two different multipliers equal is beyond the
  // solver.
  wire [39:0] lead = u_sched.lead_ticks;
  wire [39:0] tail_fixed = u_sched.sts_ticks;
  wire [6:0] op_bytes = op_msg == MSG_POLL ? 7'd4 : op_msg == MSG_RESP ? 7'd8 : op_msg == MSG_FINAL ? 7'd24 :
      7'd16;
  wire [39:0] tail = tail_fixed + (40'd88 + 40'd16 * 40'(op_bytes)) * 40'd16384;

  // property: every transmission lies inside its own slot
  wire [39:0] slot_begin = slot_start(op_sess[0], op_blk, op_round, op_slot);
  wire [39:0] slot_ticks_now = {6'd0, word_of(sess_cfg, op_sess[0], 4)[23:0], 10'd0};
  wire [39:0] after_begin = op_tx_time - lead - slot_begin;
  wire [39:0] before_end = slot_begin + slot_ticks_now - (op_tx_time + tail);
  wire tx_go = op_go && op_kind == OPK_TX;

  always_comb begin
    if (rst_n) begin
      if (tx_go) assert (!after_begin[39] && !before_end[39]);
    end
  end

  // transmissions of both roles, the responder's after an anchor
  logic anchored;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) anchored <= 1'b0;
    else if (anchor_vld) anchored <= 1'b1;
  end

  always_comb begin
    cover (rst_n && tx_go && !op_role);
    cover (rst_n && tx_go && op_role && anchored);
  end

endmodule
