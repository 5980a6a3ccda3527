module npl_sts_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         port_flush,
    input logic         arm,
    input logic         sts_key_req,
    input logic [  2:0] sts_key_sess,
    input logic [ 31:0] sts_key_ctr,
    input logic [  2:0] sts_key_tag,
    input logic         key_sts_gnt,
    input logic         key_sts_vld,
    input logic         key_sts_err,
    input logic [  2:0] key_sts_tag,
    input logic         block_write,
    input logic [  2:0] pending,
    input logic         sts_coef_vld,
    input logic [126:0] sts_coef,
    input logic         acq_coef_take,
    input logic         coef_clear,
    input logic         sts_tx_rdy,
    input logic         tx_sts_rd,
    input logic         sts_chk_done,
    input logic         sts_fail,
    input logic [  1:0] sts_chk_res
);

  logic [2:0] granted_tag;
  logic granted_since_flush;
  logic [7:0] frame;
  logic [7:0] owed_frame[2][4];
  logic [2:0] owed_count[2];
  logic answer;
  logic answer_seq;
  logic answer_current;

  // frame of every request still owed an answer, per sequence bit, in grant order
  assign answer = key_sts_vld || key_sts_err;
  assign answer_seq = key_sts_tag[0];
  assign answer_current = owed_count[answer_seq] != 0 && owed_frame[answer_seq][0] == frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '0;
      owed_count <= '{default: '0};
      owed_frame <= '{default: '0};
    end else if (port_flush) begin
      frame <= frame + 8'd1;
      owed_count <= '{default: '0};
    end else begin
      if (flush || arm) frame <= frame + 8'd1;
      for (int b = 0; b < 2; b++) begin
        logic [2:0] count;
        count = owed_count[b];
        if (answer && answer_seq == 1'(b) && count != 0) begin
          for (int i = 0; i < 3; i++) owed_frame[b][i] <= owed_frame[b][i+1];
          count = count - 3'd1;
        end
        if (sts_key_req && key_sts_gnt && sts_key_tag[0] == 1'(b)) begin
          owed_frame[b][count[1:0]] <= frame;
          count = count + 3'd1;
        end
        owed_count[b] <= count;
      end
    end
  end

  // tag of the last accepted request, forgotten at every flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_tag <= '0;
      granted_since_flush <= 1'b0;
    end else if (flush) begin
      granted_since_flush <= 1'b0;
    end else if (sts_key_req && key_sts_gnt) begin
      granted_tag <= sts_key_tag;
      granted_since_flush <= 1'b1;
    end
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_key_req && !key_sts_gnt && !flush |=> sts_key_req && $stable(
      {sts_key_sess, sts_key_ctr, sts_key_tag}))
  else $error("%m: key request dropped or changed before its grant");

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_write |-> granted_since_flush && key_sts_tag == granted_tag && !key_sts_err)
  else $error("%m: block taken from a response of another frame");

  a_block_of_this_frame :
  assert property (@(posedge clk) disable iff (!rst_n) block_write |-> answer_current)
  else $error("%m: block taken from an answer owed to an earlier frame");

  a_no_grant_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !(port_flush && sts_key_req && key_sts_gnt))
  else $error("%m: STS request granted in a flush cycle");

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_count[0] <= 3'd2 && owed_count[1] <= 3'd2)
  else $error("%m: more than two answers owed under one tag");

  a_two_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 3'd2)
  else $error("%m: more than two blocks held or asked for");

  a_coef_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_coef_vld && !acq_coef_take |=> $stable(sts_coef))
  else $error("%m: sts_coef changed before it was taken");

  a_coef_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_coef_vld && !acq_coef_take && !coef_clear |=> sts_coef_vld)
  else $error("%m: sts_coef_vld dropped before the take");

  a_tx_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_sts_rd && !flush |-> sts_tx_rdy)
  else $error("%m: sts pulse read from an empty queue");

  a_no_vld_err :
  assert property (@(posedge clk) disable iff (!rst_n) !(key_sts_vld && key_sts_err))
  else $error("%m: key response with both vld and err");

  c_stale : cover property (@(posedge clk) disable iff (!rst_n)
      (key_sts_vld || key_sts_err) && !block_write && granted_since_flush);
  c_take : cover property (@(posedge clk) disable iff (!rst_n) acq_coef_take && sts_coef_vld);

  // every check has an outcome, and STS_FAIL is given for FAIL and UNVERIFIED
  a_chk_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_chk_done |-> !$isunknown(sts_chk_res) && sts_chk_res != 2'd0 && sts_fail == (sts_chk_res != 2'd1))
  else $error("%m: STS check outcome %0d with STS_FAIL %0b", sts_chk_res, sts_fail);

endmodule

bind npl_sts npl_sts_chk u_sts_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (u_gen.stop || u_gen.error_end),
    .port_flush   (u_gen.flush),
    .arm          (u_gen.arm),
    .sts_key_req  (sts_key_req),
    .sts_key_sess (sts_key_sess),
    .sts_key_ctr  (sts_key_ctr),
    .sts_key_tag  (sts_key_tag),
    .key_sts_gnt  (key_sts_gnt),
    .key_sts_vld  (key_sts_vld),
    .key_sts_err  (key_sts_err),
    .key_sts_tag  (key_sts_tag),
    .block_write  (u_gen.response_ok),
    .pending      (u_gen.pending),
    .sts_coef_vld (sts_coef_vld),
    .sts_coef     (sts_coef),
    .acq_coef_take(acq_coef_take),
    .coef_clear   (u_gen.stop || u_gen.error_end || rrc_sts_arm),
    .sts_tx_rdy   (sts_tx_rdy),
    .tx_sts_rd    (tx_sts_rd),
    .sts_chk_done (sts_chk_done),
    .sts_fail     (sts_fail),
    .sts_chk_res  (sts_chk_res)
);
