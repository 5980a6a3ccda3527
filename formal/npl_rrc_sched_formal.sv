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
    input logic [ 39:0] systime,
    input logic         seq_busy,
    input logic         act_vld,
    input logic [  1:0] act_kind,
    input logic         anchor_vld,
    input logic [ 39:0] anchor_ts,
    input logic         draw_done,
    input logic         draw_err,
    input logic [  4:0] draw_value
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rrc_regs.vh"
  `include "npl_rec.vh"

  localparam int SESSIONS = 2;
`ifndef NPL_SLOT_LEN
  `define NPL_SLOT_LEN 10156
`endif
`ifndef NPL_SLOTS
  `define NPL_SLOTS 5
`endif
  localparam logic [23:0] SLOT_LEN_FIXED = 24'(`NPL_SLOT_LEN);
  localparam logic [3:0] SLOTS_FIXED = 4'(`NPL_SLOTS);
  localparam logic [39:0] ARM_LEAD_TICKS = 40'(NPL_RRC_ARM_LEAD) * 40'd1024;
  localparam logic [3:0] PL_IDLE = 4'd0;
  localparam logic [3:0] PL_CHECK = 4'd1;
  localparam logic [3:0] PL_ROUND = 4'd2;
  localparam logic [3:0] PL_SLOT = 4'd3;
  localparam logic [3:0] PL_TIMES = 4'd4;
  localparam logic [3:0] PL_WIDEN = 4'd5;
  localparam logic [3:0] PL_WINDOW = 4'd6;
  localparam logic [3:0] PL_CLIP = 4'd7;
  localparam logic [3:0] PL_DONE = 4'd8;
  localparam logic [3:0] PL_START = 4'd9;
  localparam logic [3:0] PL_LIMITS = 4'd10;
  localparam logic [3:0] PL_DRAW = 4'd11;
  localparam logic [3:0] PL_HOP = 4'd12;
  localparam logic [1:0] ACT_NEXT = 2'd0;
  localparam logic [39:0] RX_END_TICKS = 40'(NPL_RRC_ARM_LEAD + NPL_RRC_RX_END) * 40'd1024;

  // reset for the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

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
  logic held;
  logic held_anchor_ok;
  logic held_anchored;
  logic held_act_done;

  npl_rrc_sched #(
      .SESSIONS(SESSIONS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .systime      (systime),
      .sfd_ok       (1'b1),
      .start        (host_start),
      .stop         (host_stop),
      .hold         (host_hold),
      .sess_cfg     (sess_cfg),
      .frm_cfg      (frm_cfg),
      .tx_margin    (tx_margin),
      .fifo_free    (fifo_free),
      .seq_busy     (seq_busy),
      .seq_sess     (op_sess),
      .seq_sched    (held),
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

  // abstract sequencer
  logic go_last;
  logic start_seen;
  logic [ 1:0] age;
  logic [39:0] lead_last;
  logic [39:0] sts_last;
  wire warm = age == 2'd3;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_anchor_ok <= 1'b0;
      held_anchored <= 1'b0;
      held_act_done <= 1'b0;
      go_last <= 1'b0;
      start_seen <= 1'b0;
      age <= 2'd0;
      lead_last <= '0;
      sts_last <= '0;
    end else begin
      if (op_go) begin
        held <= 1'b1;
        held_anchor_ok <= op_kind == NPL_OPK_RX && op_role && op_msg == NPL_MSG_POLL;
        held_anchored <= 1'b0;
        held_act_done <= 1'b0;
      end else if (!seq_busy) begin
        held <= 1'b0;
      end
      if (anchor_vld) begin
        held_anchor_ok <= 1'b0;
        held_anchored <= 1'b1;
      end
      if (act_vld) held_act_done <= 1'b1;
      go_last <= op_go;
      lead_last <= u_sched.lead_ticks;
      sts_last <= u_sched.sts_ticks;
      if (host_start) start_seen <= 1'b1;
      if (!warm) age <= age + 2'd1;
    end
  end

  // The session table and the frame format hold still for the whole run. The scheduler
  // takes the table after SESS_START and the frame lengths in every cycle.
  logic [511:0] sess_cfg_q;
  logic [255:0] frm_cfg_q;
  always_ff @(posedge clk) begin
    sess_cfg_q <= sess_cfg;
    frm_cfg_q <= frm_cfg;
  end

  always_comb begin
    assume (sess_cfg == sess_cfg_q && frm_cfg == frm_cfg_q);
    // SLOT_LEN and SLOTS of both sessions are fixed (NPL_SLOT_LEN, NPL_SLOTS), because the
    // solver does not relate the round and slot multiples of free lengths from one cycle
    // to the next within minutes. Every other session word and the frame format are free.
    for (int s = 0; s < SESSIONS; s++) begin
      assume (word_of(s[0], NPL_SESS_W_SLOT_LEN)[23:0] == SLOT_LEN_FIXED);
      assume (slots_of(s[0]) == SLOTS_FIXED);
    end
`ifdef NPL_SLOT_LEAD
    if (rst_n && warm) assert (u_sched.lead_ticks == lead_last && u_sched.sts_ticks == sts_last);
`else
    if (rst_n && warm) assume (u_sched.lead_ticks == lead_last && u_sched.sts_ticks == sts_last);
`endif
    if (rst_n) begin
      if (start_seen) assume (!host_start);
      if (go_last) assume (seq_busy);
      if (act_vld) assume (held && !held_act_done && seq_busy);
      if (anchor_vld) assume (held && held_anchor_ok && !held_act_done && !act_vld);
      // The scheduler moves its grid three cycles after an anchor and steps a round or
      // block from sums that follow a cycle later, so it relies on the outcome NEXT here.
      if (act_vld && held_anchored) assume (act_kind == ACT_NEXT);
      if (draw_done) assume (draw_req && draw_value < draw_count);
      if (!draw_done) assume (!draw_err);
    end
  end

  // session words
  function automatic logic [31:0] word_of(input logic s, input int w);
    return sess_cfg[{s, 8'd0}+w*32+:32];
  endfunction

  function automatic logic [39:0] blk_start_of(input logic s);
    return {word_of(1'(s), NPL_SESS_W_BLK_START_HI)[7:0], word_of(1'(s), NPL_SESS_W_BLK_START_LO)};
  endfunction

  function automatic logic [39:0] blk_ticks_of(input logic s);
    return {word_of(1'(s), NPL_SESS_W_BLK_LEN)[29:0], 10'd0};
  endfunction

  function automatic logic [39:0] slot_ticks_of(input logic s);
    return {6'd0, word_of(1'(s), NPL_SESS_W_SLOT_LEN)[23:0], 10'd0};
  endfunction

  function automatic logic [3:0] slots_of(input logic s);
    return word_of(1'(s), NPL_SESS_W_BLK_START_HI)[NPL_SESS_SLOTS_LSB+:NPL_SESS_SLOTS_W];
  endfunction

  function automatic logic [4:0] rounds_of(input logic s);
    return word_of(1'(s), NPL_SESS_W_BLK_START_HI)[NPL_SESS_ROUNDS_LSB+:NPL_SESS_ROUNDS_W];
  endfunction

  function automatic logic [39:0] reply_of(input logic s);
    return {8'd0, word_of(1'(s), NPL_SESS_W_REPLY)};
  endfunction

  function automatic logic [39:0] margin_of(input logic s);
    return {14'd0, word_of(1'(s), NPL_SESS_W_WIN)[NPL_SESS_MARGIN_LSB+:NPL_SESS_MARGIN_W], 10'd0};
  endfunction

  // Lead and STS tail as the scheduler holds them. Task slot_lead proves that they hold
  // still from the fourth cycle while the frame format does, and task slot assumes it,
  // because the solver cannot relate two copies of their multiplier in one step.
  wire [39:0] lead = u_sched.lead_ticks;
  wire [39:0] sts_part = u_sched.sts_ticks;

  function automatic logic [39:0] tail_of(input logic [7:0] msg);
    logic [6:0] bytes;
    bytes = msg == NPL_MSG_POLL ? 7'd4 : msg == NPL_MSG_RESP ? 7'd8 : msg == NPL_MSG_FINAL ? 7'd24 : 7'd16;
    return sts_part + ((40'd88 + {29'd0, bytes, 4'd0}) << 14);
  endfunction

  // reference grid of each session: the start of the block that the scheduler is in, set
  // at the session's start, stepped by one block length for every block and moved by
  // every anchor so that the POLL's slot starts at RX(POLL) - REPLY. The block step
  // follows the scheduler's block count one cycle late.
  logic [31:0] ref_blk[SESSIONS];
  logic [39:0] ref_time[SESSIONS];
  logic [SESSIONS-1:0] ok_q;
  logic first_q;
  logic [SESSIONS-1:0] moved_q;

  wire [2:0] pl_sess = u_sched.pl_sess;
  wire [3:0] pl_state = u_sched.pl_state;

  // anchors in the scheduler's two stages
  logic [SESSIONS-1:0] anchor_one;
  logic [SESSIONS-1:0] anchor_two;
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      anchor_one[s] = u_sched.anchor_s1 && u_sched.anchor_at_s1 == 1'(s);
      anchor_two[s] = u_sched.anchor_s2 && u_sched.anchor_at_s2 == 1'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        ref_blk[s]  <= '0;
        ref_time[s] <= '0;
      end
      ok_q <= '0;
      first_q <= 1'b0;
      moved_q <= '0;
    end else begin
      if (pl_state == PL_START) first_q <= 1'b1;
      else if (pl_state == PL_DONE) first_q <= 1'b0;
      moved_q <= anchor_two;
      for (int s = 0; s < SESSIONS; s++) begin
        if (pl_state == PL_START && pl_sess == s) begin
          ref_blk[s]  <= {16'd0, word_of(s[0], NPL_SESS_W_WIN)[NPL_SESS_BLK_INDEX_LSB+:NPL_SESS_BLK_INDEX_W]};
          ref_time[s] <= blk_start_of(s[0]);
        end else if (anchor_vld && op_sess == s) begin
          ref_time[s] <= block_time(s[0]) + (anchor_ts - reply_of(s[0])) - round_time(s[0], u_sched.round_q[s]);
        end else if (u_sched.blk_q[s] != ref_blk[s]) begin
          ref_blk[s]  <= u_sched.blk_q[s];
          ref_time[s] <= ref_time[s] + blk_ticks_of(s[0]);
        end
        if (pl_state == PL_DONE && first_q && pl_sess == s && !u_sched.pl_bad) ok_q[s] <= 1'b1;
      end
    end
  end

  function automatic logic [39:0] block_time(input logic s);
    return ref_time[s] + (u_sched.blk_q[s] == ref_blk[s] ? 40'd0 : blk_ticks_of(1'(s)));
  endfunction

  // Multiples of the slot and round lengths, by repeated addition as the grid is defined.
  // The solver relates them across cycles far more easily than products of a count.
  logic [39:0] slot_multiple [SESSIONS][16];
  logic [39:0] round_multiple[SESSIONS][32];
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      slot_multiple[s][0] = '0;
      for (int k = 1; k < 16; k++) slot_multiple[s][k] = slot_multiple[s][k-1] + slot_ticks_of(s[0]);
      round_multiple[s][0] = '0;
      for (int r = 1; r < 32; r++) round_multiple[s][r] = round_multiple[s][r-1] + slot_multiple[s][slots_of(s[0])];
    end
  end

  // Round start against the scheduler's block start, which grd_block_time ties to the
  // reference. The solver relates the scheduler's steps far more easily in this form.
  logic [39:0] round_offset[SESSIONS];
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) round_offset[s] = u_sched.round_time_q[s] - u_sched.blk_time_q[s];
  end

  function automatic logic [39:0] round_len(input logic s);
    return slot_multiple[s][slots_of(s)];
  endfunction

  function automatic logic [39:0] round_time(input logic s, input logic [4:0] round);
    return block_time(s) + round_multiple[s][round];
  endfunction

  function automatic logic [39:0] slot_time(input logic s, input logic [4:0] round, input logic [3:0] slot);
    return round_time(s, round) + slot_multiple[s][slot];
  endfunction

  // slot plan limits that SESS_START enforces
  function automatic logic [3:0] cprime_of(input logic s);
    logic [31:0] ctrl;
    logic [3:0] cslots;
    ctrl = word_of(1'(s), NPL_SESS_W_CTRL);
    cslots = ctrl[NPL_SESS_CONT] ? word_of(1'(s), NPL_SESS_W_BLK_START_HI)[NPL_SESS_CSLOTS_LSB+:NPL_SESS_CSLOTS_W] : 4'd0;
    return cslots == 4'd0 ? 4'd1 : cslots;
  endfunction

  function automatic logic [4:0] last_slot_of(input logic s);
    return {1'b0, cprime_of(s)} + (word_of(1'(s), NPL_SESS_W_CTRL)[NPL_SESS_REPORT] ? 5'd2 : 5'd1);
  endfunction

  function automatic logic valid_of(input logic s);
    return reply_of(1'(s)) >= lead + ARM_LEAD_TICKS + margin_of(1'(s)) &&
        reply_of(1'(s)) + margin_of(1'(s)) + tail_of(NPL_MSG_FINAL) <= slot_ticks_of(1'(s)) &&
        last_slot_of(1'(s)) < {1'b0, slots_of(1'(s))} && rounds_of(1'(s)) != 5'd0;
  endfunction

  // property: every transmission lies inside its own slot
  wire         tx_go = op_go && op_kind == NPL_OPK_TX;
  wire         go_at = op_sess[0];
  wire [ 39:0] go_slot = slot_time(go_at, op_round, op_slot);
  wire [ 39:0] go_offset = op_tx_time - go_slot;
  wire [ 39:0] after_begin = go_offset - lead;
  wire [ 39:0] before_end = slot_ticks_of(go_at) - (go_offset + tail_of(op_msg));

  always_comb begin
    if (rst_n && tx_go) begin
      prp_start : assert (!after_begin[39]);
      prp_end : assert (!before_end[39]);
      prp_own : assert (op_blk == u_sched.blk_q[go_at] && op_slot < slots_of(go_at) && op_round < rounds_of(go_at));
    end
  end

  // Invariants that make the property inductive. They tie the scheduler's state to the
  // reference grid and pass each session from one owner to the next. Their names start
  // with the group that one task proves (npl_rrc.sby).
  wire pl_busy = pl_state != PL_IDLE;
  wire pl_at = pl_sess[0];

  // control
  function automatic logic [5:0] check_stage(input logic [3:0] state);
    case (state)
      PL_LIMITS: return 6'b000001;
      PL_SLOT: return 6'b000010;
      PL_TIMES: return 6'b000100;
      PL_WIDEN: return 6'b001000;
      PL_WINDOW: return 6'b010000;
      PL_CLIP: return 6'b100000;
      default: return 6'b000000;
    endcase
  endfunction

  wire first_plan = pl_state == PL_LIMITS || (pl_state >= PL_SLOT && pl_state <= PL_DONE);
  wire [39:0] final_tail = sts_last + 40'((88 + 16 * NPL_MSG_LEN_FINAL) << 14);

  always_comb begin
    if (rst_n) begin
      ctl_ranges : assert (pl_sess < 3'd2 && op_sess < 3'd2 && !u_sched.stale_q && pl_state <= PL_HOP);
      ctl_draw : assert (draw_req == (pl_state == PL_DRAW));
      ctl_frame : assert (!u_sched.lead_ticks[39] && u_sched.sts_ticks[39:26] == '0);
      if (age != 2'd0) begin
        ctl_frame_sums : assert (u_sched.lead_arm_ticks == lead_last + ARM_LEAD_TICKS &&
                                 u_sched.lead_rx_ticks == lead_last + RX_END_TICKS &&
                                 u_sched.final_tail_ticks == final_tail);
      end
      if (go_last) ctl_go_last : assert (held && !held_act_done);
      if (op_go) ctl_go : assert (!held && (op_kind == NPL_OPK_REC || ok_q[go_at]));
      if (start_seen) ctl_age : assert (age != 2'd0);
      if (pl_busy || ok_q != '0) ctl_warm : assert (age >= 2'd2);
      if ((pl_busy && pl_state != PL_START) || first_q || ok_q != '0 || u_sched.need_q != '0 ||
          u_sched.plan_q != '0 || op_go || held) begin
        ctl_warm_run : assert (warm);
      end
      if (!start_seen) begin
        ctl_idle_plan : assert (u_sched.run_q == '0 && u_sched.plan_q == '0 && u_sched.need_q == '0);
        ctl_idle_seq : assert (u_sched.start_q == '0 && !pl_busy && !held && !op_go && ok_q == '0 && !first_q);
      end
      ctl_first : assert (first_q ? first_plan && !ok_q[pl_at] : pl_state != PL_LIMITS);
      ctl_check_step : assert (u_sched.chk_step == (first_q ? check_stage(pl_state) : 6'd0));
      if (u_sched.pl_bad) ctl_bad : assert (first_q && pl_state == PL_DONE);
      if (held && held_anchor_ok) begin
        ctl_anchor : assert (op_kind == NPL_OPK_RX && op_role && op_msg == NPL_MSG_POLL && ok_q[go_at] &&
                             op_slot == 4'd0 && !held_anchored);
      end
      if ((held && !held_act_done) || op_go) begin
        ctl_op_pos : assert (op_blk == u_sched.blk_q[go_at] && op_round == u_sched.round_q[go_at] &&
                           op_slot == u_sched.slot_q[go_at]);
      end
    end
  end

  // one owner of each session at a time
  for (genvar s = 0; s < SESSIONS; s++) begin : g_owner
    wire holds = held && !held_act_done && go_at == s;
    // The sequencer may drop an operation after its anchor without an outcome, which
    // leaves the session with no owner.
    wire anchored_op = holds && held_anchored && !held_anchor_ok;
    wire next_job = u_sched.need_q[s] && u_sched.need_kind_q[s] == ACT_NEXT;
    wire no_owner = !u_sched.start_q[s] && !(pl_busy && pl_at == s) && !u_sched.need_q[s] && !u_sched.plan_q[s] &&
        !(op_go && go_at == s) && !holds;
    wire unplanned = !(pl_busy && pl_at == s && pl_state != PL_CHECK) && !u_sched.plan_q[s] && !(op_go && go_at == s);
    always_comb begin
      if (rst_n) begin
        ctl_one_owner : assert (3'(u_sched.start_q[s]) + 3'(pl_busy && pl_at == s) + 3'(u_sched.need_q[s]) +
                              3'(u_sched.plan_q[s]) + 3'(op_go && go_at == s) + 3'(holds) <= 3'd1);
        if (u_sched.start_q[s]) ctl_pending : assert (!ok_q[s] && !u_sched.run_q[s]);
        if (pl_at == s && (pl_state == PL_START || first_q)) ctl_starting : assert (!ok_q[s]);
        if (pl_state == PL_START && pl_at == s) ctl_not_run : assert (!u_sched.run_q[s]);
        if (ok_q[s]) ctl_no_err : assert (!u_sched.err_q[s]);
        if (u_sched.plan_q[s]) ctl_plan_kind : assert (ok_q[s] || u_sched.err_q[s]);
        if (!ok_q[s] && (u_sched.need_q[s] || (pl_state == PL_CHECK && pl_at == s) || (op_go && go_at == s) ||
                         holds)) begin
          ctl_refused : assert (!u_sched.run_q[s]);
        end
        if (pl_busy && pl_at == s && pl_state != PL_START && pl_state != PL_CHECK && !first_q) begin
          ctl_planned : assert (ok_q[s]);
        end
        // an anchor on its way to the grid, and the outcome NEXT that follows it
        if (anchor_one[s]) begin
          ctl_anchor_one : assert (ok_q[s] && !anchor_two[s] && u_sched.slot_q[s] == 4'd0 && !(pl_busy && pl_at == s) &&
                                   unplanned && (anchored_op || no_owner));
        end
        if (anchor_two[s]) begin
          ctl_anchor_two : assert (u_sched.slot_q[s] == 4'd0 && ok_q[s] && !(pl_busy && pl_at == s) && unplanned &&
                                   (anchored_op || no_owner || next_job || !u_sched.run_q[s]));
        end
        if (moved_q[s]) begin
          ctl_moved : assert (u_sched.slot_q[s] == 4'd0 && ok_q[s] && unplanned &&
                              (anchored_op || no_owner || next_job || !u_sched.run_q[s] ||
                              (pl_state == PL_CHECK && pl_at == s && u_sched.pl_kind == ACT_NEXT)));
        end
      end
    end
  end

  // copies and limits of the session words
  always_comb begin
    if (rst_n && first_q) begin
      cpy_first : assert (u_sched.round_q[pl_at] == 5'd0 && u_sched.slot_q[pl_at] == 4'd0 &&
                          (pl_state == PL_LIMITS || !u_sched.err_q[pl_at]));
      cpy_check_words : assert (u_sched.chk_slot_ticks == slot_ticks_of(pl_at) && u_sched.chk_slots == slots_of(pl_at) &&
                                u_sched.chk_rounds == rounds_of(pl_at) &&
                                u_sched.chk_final_slot == {1'b0, cprime_of(pl_at)} + 5'd1 &&
                                u_sched.chk_blk_ticks == blk_ticks_of(pl_at) && u_sched.chk_reply == reply_of(pl_at) &&
                                u_sched.chk_margin == margin_of(pl_at));
      if (rounds_of(pl_at) == 5'd0 || last_slot_of(pl_at) >= {1'b0, slots_of(pl_at)}) begin
        cpy_check_count : assert (u_sched.chk_bad);
      end
      if (pl_state >= PL_SLOT && pl_state <= PL_DONE) begin
        cpy_check_parts : assert (u_sched.chk_round_lo + u_sched.chk_round_hi == round_len(pl_at) &&
                                  u_sched.chk_arm_need == lead + ARM_LEAD_TICKS + margin_of(pl_at) &&
                                  u_sched.chk_fit_part == reply_of(pl_at) + margin_of(pl_at));
      end
      if (pl_state >= PL_TIMES && pl_state <= PL_DONE) begin
        cpy_check_round : assert (u_sched.chk_round == round_len(pl_at) &&
                                  u_sched.chk_fit == reply_of(pl_at) + margin_of(pl_at) + tail_of(NPL_MSG_FINAL));
        if (reply_of(pl_at) < lead + ARM_LEAD_TICKS + margin_of(pl_at)) cpy_check_reply : assert (u_sched.chk_bad);
      end
      if (pl_state >= PL_WIDEN && pl_state <= PL_DONE) begin
        if (reply_of(pl_at) + margin_of(pl_at) + tail_of(NPL_MSG_FINAL) > slot_ticks_of(pl_at)) begin
          cpy_check_fit : assert (u_sched.chk_bad);
        end
      end
      if (pl_state == PL_DONE && !valid_of(pl_at)) cpy_check_result : assert (u_sched.pl_bad);
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_words
    always_comb begin
      if (rst_n && (ok_q[s] || (first_q && pl_at == s))) begin
        cpy_lengths : assert (u_sched.slot_len_q[s] == slot_ticks_of(1'(s)) && u_sched.rounds_q[s] == rounds_of(1'(s)) &&
                            u_sched.blk_len_q[s] == blk_ticks_of(1'(s)));
        cpy_reply : assert (u_sched.reply_q[s] == word_of(1'(s), NPL_SESS_W_REPLY) && u_sched.margin_q[s] == margin_of(1'(s)));
        cpy_ctrl : assert (u_sched.role_q[s] == word_of(1'(s), NPL_SESS_W_CTRL)[NPL_SESS_ROLE] &&
                         u_sched.report_q[s] == word_of(1'(s), NPL_SESS_W_CTRL)[NPL_SESS_REPORT] &&
                         u_sched.cont_q[s] == word_of(1'(s), NPL_SESS_W_CTRL)[NPL_SESS_CONT]);
        cpy_cslots : assert (u_sched.cslots_q[s] == (word_of(1'(s), NPL_SESS_W_CTRL)[NPL_SESS_CONT] ?
                           word_of(1'(s), NPL_SESS_W_BLK_START_HI)[NPL_SESS_CSLOTS_LSB+:NPL_SESS_CSLOTS_W] : 4'd0));
      end
      if (rst_n && (ok_q[s] || (first_q && pl_at == s && pl_state >= PL_WIDEN && pl_state <= PL_DONE))) begin
        cpy_round_len : assert (u_sched.round_len_q[s] == round_len(1'(s)));
      end
      if (rst_n && ok_q[s]) begin
        cpy_valid : assert (valid_of(1'(s)));
        cpy_position : assert ({1'b0, u_sched.slot_q[s]} <= last_slot_of(1'(s)) && u_sched.round_q[s] < rounds_of(1'(s)));
      end
    end
  end

  // grid
  always_comb begin
    if (rst_n && pl_state == PL_LIMITS) begin
      grd_first_block : assert (u_sched.blk_q[pl_at] == ref_blk[pl_at] && u_sched.blk_time_q[pl_at] == ref_time[pl_at]);
      grd_first_round : assert (u_sched.round_time_q[pl_at] == ref_time[pl_at]);
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_grid
    wire own_plan = pl_busy && pl_at == s;
    always_comb begin
      if (rst_n && (ok_q[s] || (first_q && pl_at == s))) begin
        grd_block_count : assert (u_sched.blk_q[s] == ref_blk[s] || u_sched.blk_q[s] == ref_blk[s] + 32'd1);
        if (u_sched.blk_q[s] != ref_blk[s]) begin
          grd_block_step : assert (own_plan && (pl_state == PL_ROUND || pl_state == PL_DRAW));
        end
        // the reference moves at the anchor, the scheduler's block start three cycles later
        if (!anchor_one[s] && !anchor_two[s]) grd_block_time : assert (u_sched.blk_time_q[s] == block_time(1'(s)));
        if (anchor_one[s]) begin
          grd_anchor_one : assert (u_sched.anchor_reply_s1 == reply_of(1'(s)) &&
                                   u_sched.anchor_round_s1 - u_sched.anchor_blk_s1 == round_multiple[s][u_sched.round_q[s]] &&
                                   u_sched.anchor_ts_s1 - u_sched.anchor_reply_s1 ==
                                   block_time(1'(s)) + round_multiple[s][u_sched.round_q[s]]);
        end
        if (anchor_two[s]) begin
          grd_anchor_two : assert (u_sched.anchor_base_s2 + round_multiple[s][u_sched.round_q[s]] == 40'd0 &&
                                   u_sched.anchor_round_s2 == block_time(1'(s)) + round_multiple[s][u_sched.round_q[s]]);
        end
        // each case of the round start is a solver call of its own, to keep the calls small
        if (pl_state == PL_HOP && pl_at == s) begin
          grd_hop_count : assert (u_sched.pl_hop_count <= u_sched.round_q[s] && u_sched.pl_hop_len == round_len(1'(s)) &&
                                  u_sched.round_time_q[s] == u_sched.blk_time_q[s]);
          grd_hop_time : assert (u_sched.pl_hop_time - u_sched.blk_time_q[s] == round_multiple[s][u_sched.pl_hop_count]);
        end else if (own_plan && pl_state == PL_ROUND) begin
          grd_round_next : assert (round_offset[s] == round_multiple[s][u_sched.round_q[s]]);
        end else if (own_plan && pl_state == PL_DRAW) begin
          grd_round_draw : assert (round_offset[s] == round_multiple[s][u_sched.round_q[s]]);
        end else if (own_plan) begin
          grd_round_pass : assert (round_offset[s] == round_multiple[s][u_sched.round_q[s]]);
        end else begin
          grd_round_time : assert (round_offset[s] == round_multiple[s][u_sched.round_q[s]]);
        end
        // the next round and block starts, one cycle behind the starts they are summed from
        if (ok_q[s] && !moved_q[s] && !(own_plan && (pl_state == PL_ROUND || pl_state == PL_DRAW || pl_state == PL_HOP))) begin
          grd_next_round : assert (u_sched.round_next_q[s] == u_sched.round_time_q[s] + u_sched.round_len_q[s]);
          grd_next_block : assert (u_sched.blk_next_q[s] == u_sched.blk_time_q[s] + u_sched.blk_len_q[s]);
        end
      end
    end
  end

  // the session being planned
  for (genvar s = 0; s < SESSIONS; s++) begin : g_planner
    always_comb begin
      if (rst_n && pl_busy && pl_at == s && (ok_q[s] || first_q)) begin
        if (pl_state >= PL_SLOT && pl_state <= PL_DONE) begin
          pln_words : assert (u_sched.w_slot_len == slot_ticks_of(1'(s)) && u_sched.w_reply == reply_of(1'(s)));
        end
        if (pl_state == PL_SLOT) begin
          pln_count : assert (u_sched.pl_count <= u_sched.slot_q[s]);
          pln_slot_step : assert (u_sched.pl_slot_time - u_sched.round_time_q[s] == slot_multiple[s][u_sched.pl_count]);
        end
        if (pl_state >= PL_TIMES && pl_state <= PL_DONE) begin
          pln_slot_time : assert (u_sched.pl_slot_time - u_sched.round_time_q[s] == slot_multiple[s][u_sched.slot_q[s]]);
          pln_expect : assert (u_sched.pl_expect == u_sched.pl_slot_time + reply_of(1'(s)) &&
                               u_sched.pl_rx_q == u_sched.pl_rx);
        end
        if (pl_state == PL_DRAW && draw_kind == NPL_KIND_HOP) begin
          pln_hop_draw : assert (draw_count == rounds_of(1'(s)) && u_sched.round_q[s] == 5'd0 &&
                                 u_sched.pl_hop_time == u_sched.blk_time_q[s] && u_sched.pl_hop_len == round_len(1'(s)));
        end
        if (pl_state == PL_DRAW && draw_kind != NPL_KIND_HOP) begin
          pln_cont_draw : assert (draw_kind == NPL_KIND_CONT && u_sched.slot_q[s] == 4'd0 && draw_count != 5'd0 &&
                                  draw_count == {1'b0, cprime_of(1'(s))});
        end
      end
    end
  end

  // planned and handed-over transmissions
  for (genvar s = 0; s < SESSIONS; s++) begin : g_plan
    always_comb begin
      if (rst_n && ok_q[s] && u_sched.plan_q[s]) begin
        txp_message : assert (u_sched.msg_q[s] >= NPL_MSG_POLL && u_sched.msg_q[s] <= NPL_MSG_REPORT &&
                              (u_sched.msg_q[s] == NPL_MSG_POLL) == (u_sched.slot_q[s] == 4'd0));
        if (!u_sched.rx_q[s]) begin
          txp_time : assert (u_sched.time_q[s] - u_sched.round_time_q[s] ==
                             slot_multiple[s][u_sched.slot_q[s]] + reply_of(1'(s)));
        end
      end
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_go
    always_comb begin
      if (rst_n && op_go && go_at == s && op_kind != NPL_OPK_REC) begin
        txp_go_slot : assert ((op_msg == NPL_MSG_POLL) == (op_slot == 4'd0));
      end
      if (rst_n && tx_go && go_at == s) begin
        txp_go_message : assert (ok_q[s] && op_msg >= NPL_MSG_POLL && op_msg <= NPL_MSG_REPORT);
        txp_go_time : assert (op_tx_time - u_sched.round_time_q[s] ==
                              slot_multiple[s][u_sched.slot_q[s]] + reply_of(1'(s)));
      end
    end
  end

  // the RMARKER offset into the slot, kept apart from the property for the solver
  always_comb begin
    if (rst_n && tx_go) txz_go_offset : assert (go_offset == reply_of(go_at));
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

`ifdef NPL_SCHED_OUT
  // hand-over rules that the round controller's record proof assumes, on free inputs
  localparam logic [7:0] RX_RESERVE = 8'(NPL_RX_MAX_WORDS + 1) + NPL_RRC_RANGE_RESERVE;
  localparam logic [7:0] TX_RESERVE = 8'(NPL_TX_WORDS + 1) + NPL_RRC_RANGE_RESERVE;
  localparam logic [7:0] SKIP_RESERVE = NPL_RRC_SKIP_RESERVE + NPL_RRC_RANGE_RESERVE;
  localparam logic [7:0] MISS_RESERVE = NPL_RRC_MISS_RESERVE + NPL_RRC_RANGE_RESERVE;

  logic go_allowed;
  logic [10:0] free_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_allowed <= 1'b0;
      free_last <= '0;
    end else begin
      go_allowed <= !seq_busy && !host_hold && !op_go;
      free_last <= fifo_free;
    end
  end

  always_comb begin
    if (rst_n && op_go) begin
      out_go_allowed : assert (go_allowed);
      out_go_room : assert (free_last >= {3'd0, op_reserve});
      out_go_reserve : assert (op_kind == NPL_OPK_TX && op_reserve == TX_RESERVE ||
                               op_kind == NPL_OPK_RX && op_reserve == RX_RESERVE ||
                               op_kind == NPL_OPK_REC && (op_rtype == NPL_RTYPE_ERR && op_reserve == NPL_RRC_SKIP_RESERVE ||
                               op_rtype == NPL_RTYPE_SKIP && op_reserve == SKIP_RESERVE ||
                               (op_rtype == NPL_RTYPE_RX || op_rtype == NPL_RTYPE_TX) &&
                               op_status == NPL_ST_SLOT_MISSED && op_reserve == MISS_RESERVE));
    end
  end
`endif

`ifdef NPL_STOP_ONE
  // a session that was started, not refused by its checks and never stopped keeps running
  logic [SESSIONS-1:0] stopped;
  logic [SESSIONS-1:0] started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
      started <= '0;
    end else begin
      stopped <= stopped | host_stop;
      if (pl_state == PL_START) started[pl_at] <= 1'b1;
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_stop
    always_comb begin
      if (rst_n && started[s] && !u_sched.err_q[s] && !stopped[s] && !host_stop[s]) assert (u_sched.run_q[s]);
    end
  end
`endif

endmodule
