module npl_rrc_sched #(
    parameter SESSIONS = 8,
    parameter CIR_TAPS = 1016
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [            39:0] systime,
    input  wire                    start,
    input  wire [SESSIONS-1:0]     stop,
    input  wire                    hold,
    input  wire [SESSIONS*256-1:0] sess_cfg,
    input  wire [           255:0] frm_cfg,
    input  wire [             9:0] tx_margin,
    input  wire [            10:0] fifo_free,
    input  wire                    sfd_ok,
    input  wire                    seq_busy,
    input  wire [             2:0] seq_sess,
    input  wire                    seq_sched,
    input  wire                    act_vld,
    input  wire [             1:0] act_kind,
    input  wire                    anchor_vld,
    input  wire [            39:0] anchor_ts,
    input  wire                    draw_done,
    input  wire                    draw_err,
    input  wire [             4:0] draw_value,
    input  wire                    pick_vld,
    input  wire [             2:0] pick_index,
    input  wire [            39:0] pick_time,
    output wire [SESSIONS-1:0]     plan_vld,
    output wire [SESSIONS*40-1:0]  plan_arm,
    output reg                     op_go,
    output reg  [             1:0] op_kind,
    output reg  [             2:0] op_sess,
    output reg  [             7:0] op_reserve,
    output reg  [            39:0] op_tx_time,
    output reg  [            39:0] op_rx_time,
    output reg  [            31:0] op_timeout,
    output reg  [            31:0] op_ctr,
    output reg                     op_bound,
    output reg  [            31:0] op_blk,
    output reg  [             3:0] op_status,
    output reg  [             3:0] op_rtype,
    output reg  [            31:0] op_info,
    output reg  [             7:0] op_msg,
    output reg                     op_role,
    output reg                     op_report,
    output reg                     op_retry_ok,
    output reg  [             3:0] op_attempt,
    output reg  [             4:0] op_round,
    output reg  [            39:0] op_final_time,
    output reg  [             7:0] op_ident,
    output reg  [            31:0] op_resp_id,
    output reg                     overrun,
    output reg                     draw_req,
    output reg  [             2:0] draw_sess,
    output reg  [           127:0] draw_block,
    output reg  [             4:0] draw_count,
    output reg  [             1:0] draw_kind,
    output reg  [             3:0] op_slot,
    output reg  [             3:0] op_cprime,
    output wire                    sess_run
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_rrc_regs.vh"

  localparam ALL = SESSIONS;
  localparam [ALL-1:0] SESSION_ONE = 1;
  localparam INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam [3:0] SESS_LIMIT = SESSIONS;

  localparam TS_W = NPL_TS_W;
  localparam TIMEOUT_W = 24;
  localparam [7:0] RX_RESERVE = NPL_RX_MAX_WORDS + 1 + NPL_RRC_RANGE_RESERVE;
  localparam [7:0] TX_RESERVE = NPL_TX_WORDS + 1 + NPL_RRC_RANGE_RESERVE;
  localparam [7:0] SKIP_RESERVE = NPL_RRC_SKIP_RESERVE + NPL_RRC_RANGE_RESERVE;
  localparam [7:0] MISS_RESERVE = NPL_RRC_MISS_RESERVE + NPL_RRC_RANGE_RESERVE;
  localparam [7:0] ERR_RESERVE = NPL_RRC_SKIP_RESERVE;

  // actions from the exchange
  localparam [1:0] ACT_NEXT = 2'd0;
  localparam [1:0] ACT_RETRY = 2'd1;
  localparam [1:0] ACT_BLOCK = 2'd2;
  localparam [1:0] ACT_MISS = 2'd3;

  // planner steps
  localparam PL_W = 4;
  localparam [PL_W-1:0] PL_IDLE = 4'd0;
  localparam [PL_W-1:0] PL_CHECK = 4'd1;
  localparam [PL_W-1:0] PL_ROUND = 4'd2;
  localparam [PL_W-1:0] PL_SLOT = 4'd3;
  localparam [PL_W-1:0] PL_TIMES = 4'd4;
  localparam [PL_W-1:0] PL_WIDEN = 4'd5;
  localparam [PL_W-1:0] PL_WINDOW = 4'd6;
  localparam [PL_W-1:0] PL_CLIP = 4'd7;
  localparam [PL_W-1:0] PL_DONE = 4'd8;
  localparam [PL_W-1:0] PL_START = 4'd9;
  localparam [PL_W-1:0] PL_LIMITS = 4'd10;
  localparam [PL_W-1:0] PL_DRAW = 4'd11;
  localparam [PL_W-1:0] PL_HOP = 4'd12;

  localparam [7:0] DRAW_HOP = 8'h01;
  localparam [7:0] DRAW_CONT = 8'h02;

  // frame lengths
  // The lead and sts lengths are read here by the formal wrapper only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TS_W-1:0] lead_ticks;
  wire [TS_W-1:0] sts_ticks;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TS_W-1:0] lead_arm_ticks;
  wire [TS_W-1:0] lead_rx_ticks;
  wire [TS_W-1:0] final_tail_ticks;

  // session words, copied at SESS_START
  reg [ALL-1:0] run_q;
  reg [ALL-1:0] role_q;
  reg [ALL-1:0] report_q;
  reg [ALL-1:0] hop_q;
  reg [ALL-1:0] cont_q;
  reg [3:0] cslots_q[0:ALL-1];
  reg [3:0] retry_q[0:ALL-1];
  reg [4:0] drift_q[0:ALL-1];
  reg [7:0] ident_q[0:ALL-1];
  reg [4:0] rounds_q[0:ALL-1];
  reg [TS_W-1:0] blk_len_q[0:ALL-1];
  reg [TS_W-1:0] slot_len_q[0:ALL-1];
  reg [31:0] reply_q[0:ALL-1];
  reg [31:0] resp_id_q[0:ALL-1];
  reg [TS_W-1:0] margin_q[0:ALL-1];

  // products of the session words, formed by the start check
  reg [TS_W-1:0] round_len_q[0:ALL-1];
  reg [TS_W-1:0] final_off_q[0:ALL-1];

  // schedule state
  reg [31:0] blk_q[0:ALL-1];
  reg [4:0] round_q[0:ALL-1];
  reg [3:0] slot_q[0:ALL-1];
  reg [3:0] attempt_q[0:ALL-1];
  reg [TS_W-1:0] blk_time_q[0:ALL-1];
  reg [TS_W-1:0] round_time_q[0:ALL-1];
  reg [TS_W-1:0] anchor_q[0:ALL-1];
  reg [ALL-1:0] bound_q;

  // start of the next round and of the next block of every session
  reg [TS_W-1:0] round_next_q[0:ALL-1];
  reg [TS_W-1:0] blk_next_q[0:ALL-1];

  // planned operation
  reg [ALL-1:0] plan_q;
  reg [TS_W-1:0] arm_q[0:ALL-1];
  reg [TS_W-1:0] time_q[0:ALL-1];
  reg [TS_W-1:0] close_q[0:ALL-1];
  reg [TS_W-1:0] final_q[0:ALL-1];
  reg [TS_W-1:0] tx_start_q[0:ALL-1];
  reg [ALL-1:0] rx_q;
  reg [ALL-1:0] err_q;
  reg [7:0] msg_q[0:ALL-1];

  // planner
  reg [PL_W-1:0] pl_state;
  reg [2:0] pl_sess;
  wire [INDEX_W-1:0] pl_at = pl_sess[INDEX_W-1:0];
  wire [INDEX_W-1:0] op_at = op_sess[INDEX_W-1:0];
  reg [1:0] pl_kind;
  reg [ALL-1:0] need_q;
  reg [1:0] need_kind_q[0:ALL-1];
  reg [ALL-1:0] start_q;
  reg stale_q;
  reg [TS_W-1:0] start_time_q;
  reg [3:0] pl_count;
  reg [TS_W-1:0] pl_slot_time;
  reg [TS_W-1:0] pl_round_base;
  reg pl_bad;
  reg [4:0] pl_hop_count;
  reg [TS_W-1:0] pl_hop_time;
  reg [TS_W-1:0] pl_hop_len;

  // the planned session's words, loaded at the first step of a plan
  reg [TS_W-1:0] w_slot_len;
  reg [TS_W-1:0] w_round_len;
  reg [TS_W-1:0] w_reply;
  reg [TS_W-1:0] w_margin;
  reg [TS_W-1:0] w_anchor;
  reg [4:0] w_drift;
  reg [TS_W-1:0] w_final_off;

  // times of the plan
  wire [TS_W-1:0] pl_expect;
  wire [TS_W-1:0] pl_expect_arm;
  wire [TS_W-1:0] pl_tx_start;
  wire pl_rx_q;
  wire [TS_W-1:0] pl_open;
  wire [TS_W-1:0] pl_open_arm;
  wire [TS_W-1:0] pl_close;
  wire [TS_W-1:0] pl_acc;

  // slot plan of the planned session
  wire pl_role = role_q[pl_at];
  wire pl_report = report_q[pl_at];
  wire [3:0] pl_cslots = cont_q[pl_at] ? cslots_q[pl_at] : 4'd0;
  wire [3:0] pl_cprime = (pl_cslots == 4'd0) ? 4'd1 : pl_cslots;
  wire [3:0] pl_final_slot = pl_cprime + 4'd1;
  wire [3:0] pl_last_slot = pl_report ? pl_cprime + 4'd2 : pl_final_slot;
  wire [3:0] pl_slot = slot_q[pl_at];
  reg [7:0] pl_msg;
  always @(*) begin
    if (pl_slot == 4'd0) pl_msg = NPL_MSG_POLL;
    else if (pl_slot <= pl_cprime) pl_msg = NPL_MSG_RESP;
    else if (pl_slot == pl_final_slot) pl_msg = NPL_MSG_FINAL;
    else pl_msg = NPL_MSG_REPORT;
  end
  wire pl_rx = pl_role ? ((pl_msg == NPL_MSG_POLL) | (pl_msg == NPL_MSG_FINAL)) :
      ((pl_msg == NPL_MSG_RESP) | (pl_msg == NPL_MSG_REPORT));
  wire [6:0] pl_len = (pl_msg == NPL_MSG_POLL) ? NPL_MSG_LEN_POLL :
      (pl_msg == NPL_MSG_RESP) ? NPL_MSG_LEN_RESP :
      (pl_msg == NPL_MSG_FINAL) ? NPL_MSG_LEN_FINAL : NPL_MSG_LEN_REPORT;
  wire pl_more_rounds = ({1'b0, round_q[pl_at]} + 6'd1) < {1'b0, rounds_q[pl_at]};

  // session table fields of the session being started
  /* verilator lint_off UNUSEDSIGNAL */
  wire [255:0] st_words = sess_cfg[pl_at*256+:256];
  wire [31:0] st_ctrl = st_words[32*NPL_SESS_W_CTRL+:32];
  wire [31:0] st_hi = st_words[32*NPL_SESS_W_BLK_START_HI+:32];
  wire [31:0] st_win = st_words[32*NPL_SESS_W_WIN+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] st_rounds = st_hi[NPL_SESS_ROUNDS_LSB+:NPL_SESS_ROUNDS_W];
  wire [3:0] st_slots = st_hi[NPL_SESS_SLOTS_LSB+:NPL_SESS_SLOTS_W];
  wire [31:0] st_blk_len = st_words[32*NPL_SESS_W_BLK_LEN+:32];
  wire [23:0] st_slot_len = st_words[32*NPL_SESS_W_SLOT_LEN+:24];
  wire [TS_W-1:0] st_blk_start = {st_hi[7:0], st_words[32*NPL_SESS_W_BLK_START_LO+:32]};
  wire [3:0] st_cslots = st_ctrl[NPL_SESS_CONT] ? st_hi[NPL_SESS_CSLOTS_LSB+:NPL_SESS_CSLOTS_W] :
      4'd0;
  wire [4:0] st_cprime = (st_cslots == 4'd0) ? 5'd1 : {1'b0, st_cslots};
  wire [4:0] st_need_slots = st_cprime + (st_ctrl[NPL_SESS_REPORT] ? 5'd3 : 5'd2);
  wire [TS_W-1:0] st_reply = {8'd0, st_words[32*NPL_SESS_W_REPLY+:32]};
  wire [TS_W-1:0] st_margin = {14'd0, st_win[NPL_SESS_MARGIN_LSB+:NPL_SESS_MARGIN_W], 10'd0};
  wire [TS_W-1:0] st_slot_ticks = {6'd0, st_slot_len, 10'd0};
  wire [TS_W-1:0] st_blk_ticks = {st_blk_len[29:0], 10'd0};

  // start check, one product, sum or comparison a cycle alongside the first plan
  localparam CHK_STEPS = 6;
  reg [CHK_STEPS-1:0] chk_step;
  reg [TS_W-1:0] chk_slot_ticks;
  reg [3:0] chk_slots;
  reg [4:0] chk_rounds;
  reg [4:0] chk_final_slot;
  reg [TS_W-1:0] chk_blk_ticks;
  reg [TS_W-1:0] chk_blk_start;
  reg [TS_W-1:0] chk_reply;
  reg [TS_W-1:0] chk_margin;
  reg [TS_W-1:0] chk_round_lo;
  reg [TS_W-1:0] chk_round_hi;
  reg [TS_W-1:0] chk_final_lo;
  reg [TS_W-1:0] chk_final_hi;
  reg [TS_W-1:0] chk_final_top;
  reg [TS_W-1:0] chk_round;
  reg [TS_W-1:0] chk_final_sum;
  reg [TS_W-1:0] chk_used_lo;
  reg [TS_W-1:0] chk_used_hi;
  reg [TS_W-1:0] chk_used_top;
  reg [TS_W-1:0] chk_used_sum;
  reg [TS_W-1:0] chk_used;
  reg [TS_W-1:0] chk_arm_need;
  reg [TS_W-1:0] chk_fit_part;
  reg [TS_W-1:0] chk_fit;
  reg chk_bad;
  wire [TS_W-1:0] chk_ahead = chk_blk_start - start_time_q;
  wire [TS_W-1:0] chk_final_off = chk_final_sum + chk_final_top;

  // next planner job, lowest session first; a session stopped in this cycle is not taken
  wire [ALL-1:0] start_live = start_q & ~stop;
  reg [INDEX_W-1:0] need_first;
  integer n;
  always @(*) begin
    need_first = {INDEX_W{1'b0}};
    for (n = ALL - 1; n >= 0; n = n - 1) begin
      if (need_q[n]) need_first = n[INDEX_W-1:0];
    end
  end

  // compare tree
  wire [ALL-1:0] due_q;
  wire [ALL-1:0] in_time_q;
  wire [ALL*TIMEOUT_W-1:0] timeouts;
  wire [ALL*TS_W-1:0] arm_times;
  wire [ALL*TS_W-1:0] open_times;
  wire [ALL*TS_W-1:0] close_times;
  wire [ALL*TS_W-1:0] tx_start_times;

  // The flags of a session whose plan ended in the cycle before were formed from its old
  // times. The pick cannot offer such a session yet, because its plan bit was low for the
  // three cycles of the compare tree, and the flags are held off for that cycle as well.
  reg [ALL-1:0] plan_new_q;

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_times
      assign arm_times[g*TS_W+:TS_W] = arm_q[g];
      assign open_times[g*TS_W+:TS_W] = time_q[g];
      assign close_times[g*TS_W+:TS_W] = close_q[g];
      assign tx_start_times[g*TS_W+:TS_W] = tx_start_q[g];
    end
  endgenerate

  npl_rrc_sched_due #(
      .SESSIONS(SESSIONS)
  ) u_due (
      .clk      (clk),
      .rst_n    (rst_n),
      .systime  (systime),
      .tx_margin(tx_margin),
      .arm      (arm_times),
      .open     (open_times),
      .close    (close_times),
      .tx_start (tx_start_times),
      .rx       (rx_q),
      .due_q    (due_q),
      .in_time_q(in_time_q),
      .timeout  (timeouts)
  );

  // dispatch
  reg seq_sched_last;
  reg [2:0] seq_sess_last;
  wire [INDEX_W-1:0] gs = pick_index[INDEX_W-1:0];
  wire pick_known = {1'b0, pick_index} < SESS_LIMIT;
  wire pick_fresh = pick_vld & pick_known & plan_q[gs] & (arm_q[gs] == pick_time) &
      ~need_q[gs] & ~((pl_state != PL_IDLE) & (pl_sess == pick_index));
  wire pick_due = pick_fresh & due_q[gs] & ~plan_new_q[gs];
  wire in_time = in_time_q[gs];
  wire held_by_self = seq_sched_last & (seq_sess_last == pick_index);
  wire [7:0] go_need = err_q[gs] ? ERR_RESERVE : ~in_time ? (held_by_self ? MISS_RESERVE :
      SKIP_RESERVE) : rx_q[gs] ? RX_RESERVE : TX_RESERVE;
  wire go_try = pick_due & ~seq_busy & ~hold & ~op_go;
  wire go_room = fifo_free >= {3'd0, go_need};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_new_q <= {ALL{1'b0}};
    end else begin
      plan_new_q <= (pl_state == PL_DONE) ? SESSION_ONE << pl_at : {ALL{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sched_last <= 1'b0;
      seq_sess_last <= 3'd0;
    end else if (seq_busy) begin
      seq_sched_last <= seq_sched;
      seq_sess_last <= seq_sess;
    end
  end

  // A responder's new anchor moves its block and round start three cycles later, and the
  // sums of the next round and block follow a cycle after that. The planner reads the
  // starts no earlier, because the outcome follows the anchor by a cycle and the planner
  // takes a job one cycle after it is posted. An anchor comes only with the outcome NEXT,
  // whose step reads neither sum.
  reg anchor_s1;
  reg anchor_s2;
  reg [INDEX_W-1:0] anchor_at_s1;
  reg [INDEX_W-1:0] anchor_at_s2;
  reg [TS_W-1:0] anchor_ts_s1;
  reg [TS_W-1:0] anchor_ts_s2;
  reg [TS_W-1:0] anchor_reply_s1;
  reg [TS_W-1:0] anchor_blk_s1;
  reg [TS_W-1:0] anchor_round_s1;
  reg [TS_W-1:0] anchor_round_s2;
  reg [TS_W-1:0] anchor_base_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_s1 <= 1'b0;
      anchor_s2 <= 1'b0;
      anchor_at_s1 <= {INDEX_W{1'b0}};
      anchor_at_s2 <= {INDEX_W{1'b0}};
      anchor_ts_s1 <= {TS_W{1'b0}};
      anchor_ts_s2 <= {TS_W{1'b0}};
      anchor_reply_s1 <= {TS_W{1'b0}};
      anchor_blk_s1 <= {TS_W{1'b0}};
      anchor_round_s1 <= {TS_W{1'b0}};
      anchor_round_s2 <= {TS_W{1'b0}};
      anchor_base_s2 <= {TS_W{1'b0}};
    end else begin
      anchor_s1 <= anchor_vld & ~stale_q;
      anchor_s2 <= anchor_s1;
      if (anchor_vld) begin
        anchor_at_s1 <= op_at;
        anchor_ts_s1 <= anchor_ts;
        anchor_reply_s1 <= {8'd0, reply_q[op_at]};
        anchor_blk_s1 <= blk_time_q[op_at];
        anchor_round_s1 <= round_time_q[op_at];
      end
      if (anchor_s1) begin
        anchor_at_s2 <= anchor_at_s1;
        anchor_ts_s2 <= anchor_ts_s1;
        anchor_round_s2 <= anchor_ts_s1 - anchor_reply_s1;
        anchor_base_s2 <= anchor_blk_s1 - anchor_round_s1;
      end
    end
  end

  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_next
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_next_q[g] <= {TS_W{1'b0}};
          blk_next_q[g] <= {TS_W{1'b0}};
        end else begin
          round_next_q[g] <= round_time_q[g] + round_len_q[g];
          blk_next_q[g] <= blk_time_q[g] + blk_len_q[g];
        end
      end
    end
  endgenerate

  assign plan_vld = plan_q & run_q;

  // sessions of the run, including one being copied and a refusal being handed over
  assign sess_run = (run_q != {ALL{1'b0}}) | (start_q != {ALL{1'b0}}) | (pl_state == PL_START) | op_go;

  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_arm
      assign plan_arm[g*TS_W+:TS_W] = arm_q[g];
    end
  endgenerate

  // slot and window times of the plan
  npl_rrc_sched_time #(
      .CIR_TAPS(CIR_TAPS)
  ) u_time (
      .clk             (clk),
      .rst_n           (rst_n),
      .frm_cfg         (frm_cfg),
      .pl_slot_time    (pl_slot_time),
      .pl_round_base   (pl_round_base),
      .w_slot_len      (w_slot_len),
      .w_round_len     (w_round_len),
      .w_reply         (w_reply),
      .w_margin        (w_margin),
      .w_anchor        (w_anchor),
      .w_drift         (w_drift),
      .w_final_off     (w_final_off),
      .pl_len          (pl_len),
      .pl_rx           (pl_rx),
      .pl_slot         (pl_slot),
      .pl_final_slot   (pl_final_slot),
      .lead_ticks      (lead_ticks),
      .sts_ticks       (sts_ticks),
      .lead_arm_ticks  (lead_arm_ticks),
      .lead_rx_ticks   (lead_rx_ticks),
      .final_tail_ticks(final_tail_ticks),
      .pl_expect       (pl_expect),
      .pl_expect_arm   (pl_expect_arm),
      .pl_tx_start     (pl_tx_start),
      .pl_rx_q         (pl_rx_q),
      .pl_open         (pl_open),
      .pl_open_arm     (pl_open_arm),
      .pl_close        (pl_close),
      .pl_acc          (pl_acc)
  );

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= {ALL{1'b0}};
      role_q <= {ALL{1'b0}};
      report_q <= {ALL{1'b0}};
      hop_q <= {ALL{1'b0}};
      cont_q <= {ALL{1'b0}};
      plan_q <= {ALL{1'b0}};
      rx_q <= {ALL{1'b0}};
      err_q <= {ALL{1'b0}};
      bound_q <= {ALL{1'b0}};
      need_q <= {ALL{1'b0}};
      start_q <= {ALL{1'b0}};
      stale_q <= 1'b0;
      start_time_q <= {TS_W{1'b0}};
      for (s = 0; s < ALL; s = s + 1) begin
        retry_q[s] <= 4'd0;
        drift_q[s] <= 5'd0;
        ident_q[s] <= 8'd0;
        rounds_q[s] <= 5'd0;
        blk_len_q[s] <= {TS_W{1'b0}};
        slot_len_q[s] <= {TS_W{1'b0}};
        reply_q[s] <= 32'd0;
        resp_id_q[s] <= 32'd0;
        margin_q[s] <= {TS_W{1'b0}};
        round_len_q[s] <= {TS_W{1'b0}};
        final_off_q[s] <= {TS_W{1'b0}};
        blk_q[s] <= 32'd0;
        round_q[s] <= 5'd0;
        slot_q[s] <= 4'd0;
        attempt_q[s] <= 4'd0;
        blk_time_q[s] <= {TS_W{1'b0}};
        round_time_q[s] <= {TS_W{1'b0}};
        anchor_q[s] <= {TS_W{1'b0}};
        arm_q[s] <= {TS_W{1'b0}};
        time_q[s] <= {TS_W{1'b0}};
        close_q[s] <= {TS_W{1'b0}};
        final_q[s] <= {TS_W{1'b0}};
        tx_start_q[s] <= {TS_W{1'b0}};
        msg_q[s] <= 8'd0;
        need_kind_q[s] <= 2'd0;
      end
      pl_state <= PL_IDLE;
      pl_sess <= 3'd0;
      pl_kind <= 2'd0;
      pl_count <= 4'd0;
      pl_slot_time <= {TS_W{1'b0}};
      pl_bad <= 1'b0;
      pl_hop_count <= 5'd0;
      pl_hop_time <= {TS_W{1'b0}};
      pl_hop_len <= {TS_W{1'b0}};
      w_slot_len <= {TS_W{1'b0}};
      w_round_len <= {TS_W{1'b0}};
      w_reply <= {TS_W{1'b0}};
      w_margin <= {TS_W{1'b0}};
      w_anchor <= {TS_W{1'b0}};
      w_drift <= 5'd0;
      w_final_off <= {TS_W{1'b0}};
      pl_round_base <= {TS_W{1'b0}};
      chk_step <= {CHK_STEPS{1'b0}};
      chk_slot_ticks <= {TS_W{1'b0}};
      chk_slots <= 4'd0;
      chk_rounds <= 5'd0;
      chk_final_slot <= 5'd0;
      chk_blk_ticks <= {TS_W{1'b0}};
      chk_blk_start <= {TS_W{1'b0}};
      chk_reply <= {TS_W{1'b0}};
      chk_margin <= {TS_W{1'b0}};
      chk_round_lo <= {TS_W{1'b0}};
      chk_round_hi <= {TS_W{1'b0}};
      chk_final_lo <= {TS_W{1'b0}};
      chk_final_hi <= {TS_W{1'b0}};
      chk_final_top <= {TS_W{1'b0}};
      chk_round <= {TS_W{1'b0}};
      chk_final_sum <= {TS_W{1'b0}};
      chk_used_lo <= {TS_W{1'b0}};
      chk_used_hi <= {TS_W{1'b0}};
      chk_used_top <= {TS_W{1'b0}};
      chk_used_sum <= {TS_W{1'b0}};
      chk_used <= {TS_W{1'b0}};
      chk_arm_need <= {TS_W{1'b0}};
      chk_fit_part <= {TS_W{1'b0}};
      chk_fit <= {TS_W{1'b0}};
      chk_bad <= 1'b0;
      draw_req <= 1'b0;
      draw_sess <= 3'd0;
      draw_block <= 128'd0;
      draw_count <= 5'd0;
      draw_kind <= NPL_KIND_HOP;
      op_slot <= 4'd0;
      op_cprime <= 4'd1;
      op_go <= 1'b0;
      op_kind <= NPL_OPK_TX;
      op_sess <= 3'd0;
      op_reserve <= 8'd0;
      op_tx_time <= {TS_W{1'b0}};
      op_rx_time <= {TS_W{1'b0}};
      op_timeout <= 32'd0;
      op_ctr <= 32'd0;
      op_bound <= 1'b0;
      op_blk <= 32'd0;
      op_status <= NPL_ST_OK;
      op_rtype <= NPL_RTYPE_RX;
      op_info <= 32'd0;
      op_msg <= 8'd0;
      op_role <= 1'b0;
      op_report <= 1'b0;
      op_retry_ok <= 1'b0;
      op_attempt <= 4'd0;
      op_round <= 5'd0;
      op_final_time <= {TS_W{1'b0}};
      op_ident <= 8'd0;
      op_resp_id <= 32'd0;
      overrun <= 1'b0;
    end else begin
      op_go <= 1'b0;
      overrun <= 1'b0;

      // hand the earliest due operation to the sequencer
      if (go_try) begin
        plan_q[gs] <= 1'b0;
        if (!go_room) begin
          overrun <= 1'b1;
          if (!err_q[gs]) begin
            need_q[gs] <= 1'b1;
            need_kind_q[gs] <= (retry_ok(gs) ? ACT_RETRY : ACT_BLOCK);
          end else begin
            run_q[gs] <= 1'b0;
          end
        end else begin
          op_go <= 1'b1;
          op_sess <= pick_index;
          op_reserve <= go_need;
          op_kind <= (err_q[gs] | ~in_time) ? NPL_OPK_REC : rx_q[gs] ? NPL_OPK_RX : NPL_OPK_TX;
          op_rtype <= err_q[gs] ? NPL_RTYPE_ERR : held_by_self ? (rx_q[gs] ? NPL_RTYPE_RX :
              NPL_RTYPE_TX) : NPL_RTYPE_SKIP;
          op_status <= err_q[gs] ? NPL_ST_CFG_ERR : held_by_self ? NPL_ST_SLOT_MISSED :
              NPL_ST_SKIPPED;
          op_info <= {4'd0, slot_q[gs], 3'd0, round_q[gs], blk_q[gs][15:0]};
          op_tx_time <= time_q[gs];
          op_rx_time <= time_q[gs];
          op_timeout <= {8'd0, timeouts[gs*TIMEOUT_W+:TIMEOUT_W]};
          op_ctr <= {16'd0, round_q[gs], slot_q[gs], 7'd0};
          op_blk <= blk_q[gs];
          op_bound <= ~bound_q[gs] & ~err_q[gs] & in_time;
          op_msg <= msg_q[gs];
          op_role <= role_q[gs];
          op_report <= report_q[gs];
          op_retry_ok <= retry_ok(gs);
          op_attempt <= attempt_q[gs];
          op_round <= round_q[gs];
          op_final_time <= final_q[gs];
          op_ident <= ident_q[gs];
          op_slot <= slot_q[gs];
          op_cprime <= cprime_of(gs);
          op_resp_id <= resp_id_q[gs];
          if (~err_q[gs] & in_time) begin
            bound_q[gs] <= 1'b1;
          end
          if (err_q[gs]) begin
            run_q[gs] <= 1'b0;
          end
        end
      end

      // outcome of the operation in the sequencer
      if (act_vld & stale_q) begin
        stale_q <= 1'b0;
      end else if (act_vld) begin
        need_q[op_at] <= 1'b1;
        need_kind_q[op_at] <= act_kind;
      end
      if (anchor_s2) begin
        round_time_q[anchor_at_s2] <= anchor_round_s2;
        blk_time_q[anchor_at_s2] <= anchor_base_s2 + anchor_round_s2;
        anchor_q[anchor_at_s2] <= anchor_ts_s2;
      end

      // start check
      chk_step <= {chk_step[CHK_STEPS-2:0], 1'b0};
      if (chk_step[0]) begin
        chk_round_lo <= (chk_slots[0] ? chk_slot_ticks : {TS_W{1'b0}}) +
            (chk_slots[1] ? {chk_slot_ticks[TS_W-2:0], 1'b0} : {TS_W{1'b0}});
        chk_round_hi <= (chk_slots[2] ? {chk_slot_ticks[TS_W-3:0], 2'b0} : {TS_W{1'b0}}) +
            (chk_slots[3] ? {chk_slot_ticks[TS_W-4:0], 3'b0} : {TS_W{1'b0}});
        chk_final_lo <= (chk_final_slot[0] ? chk_slot_ticks : {TS_W{1'b0}}) +
            (chk_final_slot[1] ? {chk_slot_ticks[TS_W-2:0], 1'b0} : {TS_W{1'b0}});
        chk_final_hi <= (chk_final_slot[2] ? {chk_slot_ticks[TS_W-3:0], 2'b0} : {TS_W{1'b0}}) +
            (chk_final_slot[3] ? {chk_slot_ticks[TS_W-4:0], 3'b0} : {TS_W{1'b0}});
        chk_final_top <= (chk_final_slot[4] ? {chk_slot_ticks[TS_W-5:0], 4'b0} : {TS_W{1'b0}}) +
            chk_reply;
        chk_arm_need <= lead_arm_ticks + chk_margin;
        chk_fit_part <= chk_reply + chk_margin;
        chk_bad <= chk_bad | chk_ahead[TS_W-1] | (chk_ahead == {TS_W{1'b0}}) |
            (chk_reply < lead_rx_ticks);
      end
      if (chk_step[1]) begin
        chk_round <= chk_round_lo + chk_round_hi;
        chk_final_sum <= chk_final_lo + chk_final_hi;
        chk_fit <= chk_fit_part + final_tail_ticks;
        chk_bad <= chk_bad | (chk_reply < chk_arm_need);
      end
      if (chk_step[2]) begin
        round_len_q[pl_at] <= chk_round;
        w_round_len <= chk_round;
        final_off_q[pl_at] <= chk_final_off;
        w_final_off <= chk_final_off;
        chk_used_lo <= (chk_rounds[0] ? chk_round : {TS_W{1'b0}}) +
            (chk_rounds[1] ? {chk_round[TS_W-2:0], 1'b0} : {TS_W{1'b0}});
        chk_used_hi <= (chk_rounds[2] ? {chk_round[TS_W-3:0], 2'b0} : {TS_W{1'b0}}) +
            (chk_rounds[3] ? {chk_round[TS_W-4:0], 3'b0} : {TS_W{1'b0}});
        chk_used_top <= chk_rounds[4] ? {chk_round[TS_W-5:0], 4'b0} : {TS_W{1'b0}};
        chk_bad <= chk_bad | (chk_fit > chk_slot_ticks);
      end
      if (chk_step[3]) begin
        chk_used_sum <= chk_used_lo + chk_used_hi;
      end
      if (chk_step[4]) begin
        chk_used <= chk_used_sum + chk_used_top;
      end
      if (chk_step[5]) begin
        pl_bad <= chk_bad | (chk_blk_ticks < chk_used);
      end

      // planner
      case (pl_state)
        PL_IDLE: begin
          if (start_live != {ALL{1'b0}}) begin
            pl_sess <= widen(start_first(start_live));
            start_q[start_first(start_live)] <= 1'b0;
            pl_state <= PL_START;
          end else if (need_q != {ALL{1'b0}}) begin
            pl_sess <= widen(need_first);
            pl_kind <= need_kind_q[need_first];
            need_q[need_first] <= 1'b0;
            pl_state <= PL_CHECK;
          end
        end

        // copy the session's words; the check of them runs alongside the first plan
        PL_START: begin
          run_q[pl_at] <= 1'b1;
          role_q[pl_at] <= st_ctrl[NPL_SESS_ROLE];
          report_q[pl_at] <= st_ctrl[NPL_SESS_REPORT];
          hop_q[pl_at] <= st_ctrl[NPL_SESS_HOP];
          cont_q[pl_at] <= st_ctrl[NPL_SESS_CONT];
          cslots_q[pl_at] <= st_cslots;
          retry_q[pl_at] <= st_ctrl[NPL_SESS_RETRY_LSB+:NPL_SESS_RETRY_W];
          drift_q[pl_at] <= st_ctrl[NPL_SESS_DRIFT_LSB+:NPL_SESS_DRIFT_W];
          ident_q[pl_at] <= st_ctrl[NPL_SESS_ID_LSB+:NPL_SESS_ID_W];
          rounds_q[pl_at] <= st_rounds;
          blk_len_q[pl_at] <= st_blk_ticks;
          slot_len_q[pl_at] <= st_slot_ticks;
          reply_q[pl_at] <= st_reply[31:0];
          resp_id_q[pl_at] <= st_words[32*NPL_SESS_W_RESP_ID+:32];
          margin_q[pl_at] <= st_margin;
          blk_q[pl_at] <= {16'd0, st_win[NPL_SESS_BLK_INDEX_LSB+:NPL_SESS_BLK_INDEX_W]};
          round_q[pl_at] <= 5'd0;
          slot_q[pl_at] <= 4'd0;
          attempt_q[pl_at] <= 4'd0;
          blk_time_q[pl_at] <= st_blk_start;
          round_time_q[pl_at] <= st_blk_start;
          anchor_q[pl_at] <= systime;
          bound_q[pl_at] <= 1'b0;
          chk_step <= {{(CHK_STEPS - 1) {1'b0}}, 1'b1};
          chk_slot_ticks <= st_slot_ticks;
          chk_slots <= st_slots;
          chk_rounds <= st_rounds;
          chk_final_slot <= st_cprime + 5'd1;
          chk_blk_ticks <= st_blk_ticks;
          chk_blk_start <= st_blk_start;
          chk_reply <= st_reply;
          chk_margin <= st_margin;
          chk_bad <= (st_rounds == 5'd0) | ({1'b0, st_slots} < st_need_slots) |
              (st_blk_len[31:28] != 4'd0) | ~sfd_ok;
          pl_bad <= 1'b0;
          pl_state <= PL_LIMITS;
        end

        PL_LIMITS: begin
          err_q[pl_at] <= 1'b0;
          load_words();
          pl_state <= PL_SLOT;
        end

        // step the position by the outcome of the last operation
        PL_CHECK: begin
          if (!run_q[pl_at]) begin
            pl_state <= PL_IDLE;
          end else if ((pl_kind == ACT_MISS) && (slot_q[pl_at] < pl_cprime)) begin
            slot_q[pl_at] <= slot_q[pl_at] + 4'd1;
            pl_state <= PL_ROUND;
          end else if ((pl_kind == ACT_NEXT) && (slot_q[pl_at] == 4'd0) && pl_role &&
                       (pl_cslots != 4'd0)) begin
            draw_req <= 1'b1;
            draw_kind <= NPL_KIND_CONT;
            draw_sess <= pl_sess;
            draw_block <= {DRAW_CONT, 24'd0, resp_id_q[pl_at], blk_q[pl_at], 11'd0,
                           round_q[pl_at], 16'd0};
            draw_count <= {1'b0, pl_cslots};
            pl_state <= PL_DRAW;
          end else if ((pl_kind == ACT_NEXT) && (slot_q[pl_at] != pl_last_slot)) begin
            slot_q[pl_at] <= (slot_q[pl_at] == 4'd0) ? 4'd1 :
                (slot_q[pl_at] <= pl_cprime) ? pl_final_slot : slot_q[pl_at] + 4'd1;
            pl_state <= PL_ROUND;
          end else if ((pl_kind == ACT_RETRY) && pl_more_rounds) begin
            round_q[pl_at] <= round_q[pl_at] + 5'd1;
            slot_q[pl_at] <= 4'd0;
            attempt_q[pl_at] <= attempt_q[pl_at] + 4'd1;
            round_time_q[pl_at] <= round_next_q[pl_at];
            pl_state <= PL_ROUND;
          end else begin
            blk_q[pl_at] <= blk_q[pl_at] + 32'd1;
            round_q[pl_at] <= 5'd0;
            slot_q[pl_at] <= 4'd0;
            attempt_q[pl_at] <= 4'd0;
            bound_q[pl_at] <= 1'b0;
            blk_time_q[pl_at] <= blk_next_q[pl_at];
            round_time_q[pl_at] <= blk_next_q[pl_at];
            pl_hop_time <= blk_next_q[pl_at];
            pl_hop_len <= round_len_q[pl_at];
            if (hop_q[pl_at]) begin
              draw_req <= 1'b1;
              draw_kind <= NPL_KIND_HOP;
              draw_sess <= pl_sess;
              draw_block <= {DRAW_HOP, 88'd0, blk_q[pl_at] + 32'd1};
              draw_count <= rounds_q[pl_at];
              pl_state <= PL_DRAW;
            end else begin
              pl_state <= PL_ROUND;
            end
          end
        end

        // round of the next block drawn under the hopping key of this one
        PL_DRAW: begin
          if (draw_done && (draw_kind == NPL_KIND_CONT)) begin
            draw_req <= 1'b0;
            slot_q[pl_at] <= draw_err ? 4'd1 : draw_value[3:0] + 4'd1;
            pl_state <= PL_ROUND;
          end else if (draw_done) begin
            draw_req <= 1'b0;
            round_q[pl_at] <= draw_err ? 5'd0 : draw_value;
            pl_hop_count <= 5'd0;
            pl_state <= PL_HOP;
          end
        end

        // the drawn round's start, summed in the planner and stored when it is reached
        PL_HOP: begin
          if (pl_hop_count == round_q[pl_at]) begin
            round_time_q[pl_at] <= pl_hop_time;
            pl_state <= PL_ROUND;
          end else begin
            pl_hop_count <= pl_hop_count + 5'd1;
            pl_hop_time <= pl_hop_time + pl_hop_len;
          end
        end

        PL_ROUND: begin
          load_words();
          pl_state <= PL_SLOT;
        end

        // slot start by repeated addition
        PL_SLOT: begin
          if (pl_count == pl_slot) begin
            pl_state <= PL_TIMES;
          end else begin
            pl_count <= pl_count + 4'd1;
            pl_slot_time <= pl_slot_time + w_slot_len;
          end
        end

        PL_TIMES: begin
          if ((pl_slot == 4'd0) && !pl_role) begin
            anchor_q[pl_at] <= pl_expect;
          end
          pl_state <= PL_WIDEN;
        end

        PL_WIDEN: pl_state <= PL_WINDOW;
        PL_WINDOW: pl_state <= PL_CLIP;
        PL_CLIP: pl_state <= PL_DONE;

        PL_DONE: begin
          if (pl_bad) begin
            err_q[pl_at] <= 1'b1;
            arm_q[pl_at] <= systime;
            plan_q[pl_at] <= 1'b1;
          end else begin
            time_q[pl_at] <= pl_rx_q ? pl_open : pl_expect;
            close_q[pl_at] <= pl_close;
            final_q[pl_at] <= pl_acc;
            arm_q[pl_at] <= pl_rx_q ? pl_open_arm : pl_expect_arm;
            tx_start_q[pl_at] <= pl_tx_start;
            rx_q[pl_at] <= pl_rx_q;
            msg_q[pl_at] <= pl_msg;
            plan_q[pl_at] <= run_q[pl_at];
          end
          pl_bad <= 1'b0;
          pl_state <= PL_IDLE;
        end

        default: pl_state <= PL_IDLE;
      endcase

      if (start) begin
        start_q <= enabled_sessions(sess_cfg);
        stale_q <= seq_busy & seq_sched | op_go;
        start_time_q <= systime;
        need_q <= {ALL{1'b0}};
        plan_q <= {ALL{1'b0}};
        run_q <= {ALL{1'b0}};
        pl_state <= PL_IDLE;
        pl_bad <= 1'b0;
        chk_step <= {CHK_STEPS{1'b0}};
        draw_req <= 1'b0;
      end
      // Only the stopped sessions' bits are cleared, so that a start, plan, hand-over or
      // outcome of another session in the same cycle keeps its own update.
      for (s = 0; s < ALL; s = s + 1) begin
        if (stop[s]) begin
          run_q[s] <= 1'b0;
          plan_q[s] <= 1'b0;
          need_q[s] <= 1'b0;
          start_q[s] <= 1'b0;
        end
      end
    end
  end

  // the planned session's words into the planner's own registers
  task load_words;
    begin
      pl_count <= 4'd0;
      pl_slot_time <= round_time_q[pl_at];
      pl_round_base <= round_time_q[pl_at];
      w_slot_len <= slot_len_q[pl_at];
      w_round_len <= round_len_q[pl_at];
      w_reply <= {8'd0, reply_q[pl_at]};
      w_margin <= margin_q[pl_at];
      w_anchor <= anchor_q[pl_at];
      w_drift <= drift_q[pl_at];
      w_final_off <= final_off_q[pl_at];
    end
  endtask

  // retry allowed after a failed attempt
  function retry_ok;
    input [INDEX_W-1:0] index;
    begin
      retry_ok = (attempt_q[index] < retry_q[index]) &&
          (({1'b0, round_q[index]} + 6'd1) < {1'b0, rounds_q[index]});
    end
  endfunction

  function [3:0] cprime_of;
    input [INDEX_W-1:0] index;
    begin
      cprime_of = (cont_q[index] && (cslots_q[index] != 4'd0)) ? cslots_q[index] : 4'd1;
    end
  endfunction

  function [ALL-1:0] enabled_sessions;
    input [ALL*256-1:0] words;
    integer e;
    begin
      for (e = 0; e < ALL; e = e + 1) begin
        enabled_sessions[e] = words[e*256+NPL_SESS_ENABLE];
      end
    end
  endfunction

  function [INDEX_W-1:0] start_first;
    input [ALL-1:0] pending;
    integer f;
    begin
      start_first = {INDEX_W{1'b0}};
      for (f = ALL - 1; f >= 0; f = f - 1) begin
        if (pending[f]) start_first = f[INDEX_W-1:0];
      end
    end
  endfunction

  function [2:0] widen;
    input [INDEX_W-1:0] index;
    begin
      widen = 3'd0;
      widen[INDEX_W-1:0] = index;
    end
  endfunction

endmodule
