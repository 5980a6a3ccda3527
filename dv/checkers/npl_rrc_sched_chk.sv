module npl_rrc_sched_chk #(
    parameter int SESSIONS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] pl_state,
    input logic [         2:0] pl_sess,
    input logic [         1:0] pl_kind,
    input logic [         5:0] chk_step,
    input logic                anchor_s1,
    input logic                anchor_s2,
    input logic [         2:0] anchor_at_s1,
    input logic [         2:0] anchor_at_s2,
    input logic                pick_fresh,
    input logic [         7:0] due_q,
    input logic [         7:0] plan_new_q,
    input logic [         2:0] pick_index,
    input logic                seq_busy,
    input logic                hold,
    input logic [        10:0] fifo_free,
    input logic                op_go,
    input logic [         1:0] op_kind,
    input logic [         7:0] op_reserve,
    input logic [         3:0] op_rtype,
    input logic [         3:0] op_status
);

  localparam logic [3:0] PL_CHECK = 4'd1;
  localparam logic [3:0] PL_ROUND = 4'd2;
  localparam logic [3:0] PL_DONE = 4'd8;
  localparam logic [3:0] PL_LIMITS = 4'd10;
  localparam logic [3:0] PL_HOP = 4'd12;
  localparam logic [1:0] ACT_NEXT = 2'd0;
  localparam logic [1:0] OPK_TX = 2'd0;
  localparam logic [1:0] OPK_RX = 2'd1;
  localparam logic [1:0] OPK_REC = 2'd2;
  localparam logic [3:0] RTYPE_RX = 4'd1;
  localparam logic [3:0] RTYPE_TX = 4'd2;
  localparam logic [3:0] RTYPE_SKIP = 4'd4;
  localparam logic [3:0] RTYPE_ERR = 4'd5;
  localparam logic [3:0] ST_SLOT_MISSED = 4'd13;
  localparam logic [7:0] RX_RESERVE = 8'd47;
  localparam logic [7:0] TX_RESERVE = 8'd11;
  localparam logic [7:0] SKIP_RESERVE = 8'd10;
  localparam logic [7:0] MISS_RESERVE = 8'd9;
  localparam logic [7:0] ERR_RESERVE = 8'd2;

  wire loads = (pl_state == PL_LIMITS) || (pl_state == PL_ROUND);
  wire steps = (pl_state == PL_CHECK) || (pl_state == PL_HOP);

  // the start check ends before the first plan takes its refusal
  a_check_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) (pl_state == PL_DONE) |-> (chk_step == '0))
  else $error("%m: first plan ended while the start check was still running");

  // re-anchoring is written before the planner loads or steps the session
  a_anchor_before_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      (loads || steps) |-> !(anchor_s1 && (anchor_at_s1 == pl_sess)) && !(anchor_s2 && (anchor_at_s2 == pl_sess)))
  else $error("%m: planner reads session %0d while its re-anchoring is pending", pl_sess);

  // the next round and block sums follow a re-anchoring a cycle later, when no step reads them
  a_anchor_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      anchor_s2 ##1 (pl_state == PL_CHECK) && (pl_sess == $past(anchor_at_s2)) |-> (pl_kind == ACT_NEXT))
  else $error("%m: round or block advance of session %0d in the cycle after its re-anchoring", pl_sess);

  // the pick never offers a session whose flags are one cycle old
  a_flags_current :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_fresh && due_q[pick_index]) |-> !plan_new_q[pick_index])
  else $error("%m: session %0d picked in the cycle after its plan", pick_index);

  // hand-over rules that the round controller's record proof assumes (task sched_out)
  a_go_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) op_go |-> $past(!seq_busy && !hold && !op_go))
  else $error("%m: hand-over after a cycle with the sequencer busy, a hold or a hand-over");

  a_go_room :
  assert property (@(posedge clk) disable iff (!rst_n) op_go |-> $past(fifo_free) >= 11'(op_reserve))
  else $error("%m: hand-over reserves %0d words with %0d free", op_reserve, $past(fifo_free));

  a_go_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) op_go |->
      op_kind == OPK_TX && op_reserve == TX_RESERVE ||
      op_kind == OPK_RX && op_reserve == RX_RESERVE ||
      op_kind == OPK_REC && (op_rtype == RTYPE_ERR && op_reserve == ERR_RESERVE ||
      op_rtype == RTYPE_SKIP && op_reserve == SKIP_RESERVE ||
      (op_rtype == RTYPE_RX || op_rtype == RTYPE_TX) && op_status == ST_SLOT_MISSED && op_reserve == MISS_RESERVE))
  else $error("%m: hand-over of kind %0d, type %0d, status %0d with %0d words", op_kind, op_rtype, op_status,
              op_reserve);

endmodule

bind npl_rrc_sched npl_rrc_sched_chk #(
    .SESSIONS(SESSIONS)
) u_rrc_sched_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pl_state    (pl_state),
    .pl_sess     (pl_sess),
    .pl_kind     (pl_kind),
    .chk_step    (chk_step),
    .anchor_s1   (anchor_s1),
    .anchor_s2   (anchor_s2),
    .anchor_at_s1(3'(anchor_at_s1)),
    .anchor_at_s2(3'(anchor_at_s2)),
    .pick_fresh  (pick_fresh),
    .due_q       (8'(due_q)),
    .plan_new_q  (8'(plan_new_q)),
    .pick_index  (pick_index),
    .seq_busy    (seq_busy),
    .hold        (hold),
    .fifo_free   (fifo_free),
    .op_go       (op_go),
    .op_kind     (op_kind),
    .op_reserve  (op_reserve),
    .op_rtype    (op_rtype),
    .op_status   (op_status)
);
