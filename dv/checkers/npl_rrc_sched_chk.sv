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
    input logic [         2:0] pick_index
);

  localparam logic [3:0] PL_CHECK = 4'd1;
  localparam logic [3:0] PL_ROUND = 4'd2;
  localparam logic [3:0] PL_DONE = 4'd8;
  localparam logic [3:0] PL_LIMITS = 4'd10;
  localparam logic [3:0] PL_HOP = 4'd12;
  localparam logic [1:0] ACT_NEXT = 2'd0;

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
    .pick_index  (pick_index)
);
