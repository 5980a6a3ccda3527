module npl_key_chk #(
    parameter SESSIONS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                srst,
    input logic                rrc_abort,
    input logic [         7:0] hif_cmd,
    input logic                sts_key_req,
    input logic [         2:0] sts_key_tag,
    input logic                key_sts_gnt,
    input logic                key_sts_vld,
    input logic                key_sts_err,
    input logic [         2:0] key_sts_tag,
    input logic                rrc_key_req,
    input logic                key_rrc_gnt,
    input logic                key_rrc_vld,
    input logic                key_rrc_err,
    input logic                gnt_sts_run,
    input logic                gnt_rrc_run,
    input logic                gnt_kdf,
    input logic                kdf_req,
    input logic                ctr_wr,
    input logic [         2:0] ctr_sess,
    input logic [        31:0] ctr_value,
    input logic [SESSIONS-1:0] activate,
    input logic                wipe,
    input logic                root_valid,
    input logic [SESSIONS-1:0] act_valid,
    input logic                key_zeroizing,
    input logic [SESSIONS-1:0] key_ready
);

  localparam int CMD_ZEROIZE = 2;
  localparam int TAGS = 8;

  logic [7:0] sts_open[TAGS];
  logic [1:0] rrc_open;
  logic [SESSIONS-1:0] served;
  logic [31:0] last_ctr[SESSIONS];
  logic sts_flush;

  assign sts_flush = rrc_abort || srst || hif_cmd[CMD_ZEROIZE];

  // accepted sts tags still owed a response; a flush forgives them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) sts_open[t] <= '0;
    end else if (sts_flush) begin
      for (int t = 0; t < TAGS; t++) sts_open[t] <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        sts_open[t] <= sts_open[t] + 8'(key_sts_gnt && (sts_key_tag == t))
            - 8'((key_sts_vld || key_sts_err) && (key_sts_tag == t) && (sts_open[t] != 0));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rrc_open <= '0;
    else rrc_open <= rrc_open + 2'(key_rrc_gnt) - 2'(key_rrc_vld || key_rrc_err);
  end

  // last counter served under each session's active key
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || wipe) begin
      served <= '0;
    end else begin
      if (ctr_wr) begin
        served[ctr_sess] <= 1'b1;
        last_ctr[ctr_sess] <= ctr_value;
      end
      for (int s = 0; s < SESSIONS; s++) if (activate[s]) served[s] <= 1'b0;
    end
  end

  // arbiter handshakes
  a_sts_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) key_sts_gnt |-> sts_key_req)
  else $error("%m: sts grant without a request");

  a_rrc_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) key_rrc_gnt |-> rrc_key_req)
  else $error("%m: rrc grant without a request");

  a_kdf_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_kdf |-> kdf_req)
  else $error("%m: kdf grant without a request");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({gnt_sts_run, gnt_rrc_run, gnt_kdf}))
  else $error("%m: more than one engine grant in a cycle");

  a_sts_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gnt_rrc_run || gnt_kdf) |-> !(sts_key_req && !sts_flush && !key_zeroizing))
  else $error("%m: a lower client was granted over a waiting sts request");

  a_grants_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({key_sts_gnt, key_rrc_gnt}))
  else $error("%m: grant unknown");

  // responses
  a_sts_vld_err :
  assert property (@(posedge clk) disable iff (!rst_n) !(key_sts_vld && key_sts_err))
  else $error("%m: sts block and error together");

  a_rrc_vld_err :
  assert property (@(posedge clk) disable iff (!rst_n) !(key_rrc_vld && key_rrc_err))
  else $error("%m: rrc result and error together");

  a_sts_tag_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (key_sts_vld || key_sts_err) |-> (sts_open[key_sts_tag] != 0))
  else $error("%m: sts response with tag %0d that no open request carries", key_sts_tag);

  a_rrc_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (key_rrc_vld || key_rrc_err) |-> (rrc_open != 0))
  else $error("%m: rrc response without a request");

  a_rrc_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_rrc_gnt |-> (rrc_open == 0) || key_rrc_vld || key_rrc_err)
  else $error("%m: second rrc request accepted while one is open");

  // no counter value repeats under one key
  a_ctr_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctr_wr |-> !served[ctr_sess] || (ctr_value > last_ctr[ctr_sess]))
  else $error("%m: session %0d counter %h not above %h", ctr_sess, ctr_value, last_ctr[ctr_sess]);

  // zeroization
  a_zero_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      hif_cmd[CMD_ZEROIZE] |=> !root_valid && (act_valid == '0) && key_zeroizing)
  else $error("%m: key material left after zeroization");

  a_zero_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) key_zeroizing |-> (key_ready == '0))
  else $error("%m: session ready while zeroizing");

endmodule

bind npl_key npl_key_chk #(
    .SESSIONS(SESSIONS)
) u_key_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .srst         (srst),
    .rrc_abort    (rrc_abort),
    .hif_cmd      (hif_cmd),
    .sts_key_req  (sts_key_req),
    .sts_key_tag  (sts_key_tag),
    .key_sts_gnt  (key_sts_gnt),
    .key_sts_vld  (key_sts_vld),
    .key_sts_err  (key_sts_err),
    .key_sts_tag  (key_sts_tag),
    .rrc_key_req  (rrc_key_req),
    .key_rrc_gnt  (key_rrc_gnt),
    .key_rrc_vld  (key_rrc_vld),
    .key_rrc_err  (key_rrc_err),
    .gnt_sts_run  (gnt_sts_run),
    .gnt_rrc_run  (gnt_rrc_run),
    .gnt_kdf      (gnt_kdf),
    .kdf_req      (kdf_req),
    .ctr_wr       (ctr_wr),
    .ctr_sess     (s1_sess_q),
    .ctr_value    (s1_ctr_q),
    .activate     (u_store.activate),
    .wipe         (wipe),
    .root_valid   (u_store.root_valid_q),
    .act_valid    (u_store.act_valid_q),
    .key_zeroizing(key_zeroizing),
    .key_ready    (key_ready)
);

// no counter value repeats under one key: every served counter of a session is kept,
// tagged with the key set it was served under, until the keys are wiped
module npl_key_ctr_chk #(
    parameter SESSIONS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ctr_wr,
    input logic [         2:0] ctr_sess,
    input logic [        31:0] ctr_value,
    input logic [SESSIONS-1:0] activate,
    input logic                wipe
);

  bit          used       [SESSIONS][longint unsigned];
  logic [31:0] key_set    [SESSIONS];
  logic        repeat_seen;

  // A new key set moves the session to a new tag instead of deleting its entries. The
  // second simulator commits nonblocking writes to an associative array as a copy of the
  // whole array, which brought back the entries that a blocking delete had just removed.
  always_ff @(posedge clk) begin
    if (!rst_n || wipe) begin
      for (int s = 0; s < SESSIONS; s++) key_set[s] <= key_set[s] + 32'd1;
    end else begin
      for (int s = 0; s < SESSIONS; s++) if (activate[s]) key_set[s] <= key_set[s] + 32'd1;
      if (ctr_wr && !activate[ctr_sess]) used[ctr_sess][{key_set[ctr_sess], ctr_value}] <= 1'b1;
    end
  end

  always_comb
    repeat_seen = ctr_wr && (int'(ctr_sess) < SESSIONS)
        && used[ctr_sess].exists({key_set[ctr_sess], ctr_value});

  a_ctr_never_repeats :
  assert property (@(posedge clk) disable iff (!rst_n || wipe) !repeat_seen)
  else $error("%m: session %0d counter %h served twice under one key", ctr_sess, ctr_value);

endmodule

bind npl_key npl_key_ctr_chk #(
    .SESSIONS(SESSIONS)
) u_key_ctr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctr_wr   (ctr_wr),
    .ctr_sess (s1_sess_q),
    .ctr_value(s1_ctr_q),
    .activate (u_store.activate),
    .wipe     (wipe)
);
