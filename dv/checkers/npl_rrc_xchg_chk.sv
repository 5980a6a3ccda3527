module npl_rrc_xchg_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        op_go,
    input logic [ 7:0] op_msg,
    input logic        op_role,
    input logic        seq_end,
    input logic [ 3:0] seq_end_status,
    input logic [39:0] seq_end_ts,
    input logic        anchor_vld,
    input logic [39:0] anchor_ts
);

  localparam logic [7:0] MSG_POLL = 8'd1;
  localparam logic ROLE_RESPONDER = 1'b1;
  localparam logic [3:0] ST_OK = 4'd0;

  logic armed;

  initial begin
    armed = 1'b0;
    do @(posedge clk); while (rst_n !== 1'b0);
    armed = 1'b1;
  end

  // last operation was a responder's POLL receive
  logic poll_op;
  logic poll_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poll_op <= 1'b0;
      poll_ok <= 1'b0;
    end else begin
      if (op_go) begin
        poll_op <= (op_msg == MSG_POLL) && (op_role == ROLE_RESPONDER);
      end
      if (seq_end) begin
        poll_ok <= poll_op && (seq_end_status == ST_OK);
      end else if (anchor_vld) begin
        poll_ok <= 1'b0;
      end
    end
  end

  // anchors come only from a responder's POLL receive that ended OK, at its timestamp
  a_anchor_from_poll :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      anchor_vld |-> poll_ok && !seq_end && anchor_ts == seq_end_ts)
  else $error("%m: anchor at %h without a POLL received at the responder", anchor_ts);

endmodule

bind npl_rrc_xchg npl_rrc_xchg_chk u_npl_rrc_xchg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_go         (op_go),
    .op_msg        (op_msg),
    .op_role       (op_role),
    .seq_end       (seq_end),
    .seq_end_status(seq_end_status),
    .seq_end_ts    (seq_end_ts),
    .anchor_vld    (anchor_vld),
    .anchor_ts     (anchor_ts)
);
