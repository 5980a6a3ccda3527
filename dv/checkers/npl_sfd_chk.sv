module npl_sfd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        rrc_abort,
    input logic        rrc_rx_stop,
    input logic [39:0] sfd_systime,
    input logic [ 2:0] sfd_phase,
    input logic [ 1:0] sfd_mf_mode,
    input logic        sfd_commit_vld,
    input logic        sfd_commit,
    input logic        sfd_zk_vld,
    input logic        sfd_zk_commit,
    input logic        sfd_fp_start,
    input logic        sfd_rx_end,
    input logic        sfd_end_wait,
    input logic        sfd_ts_vld,
    input logic        sfd_sfd_det
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] SEARCH = 3'd1;
  localparam logic [2:0] LOCK = 3'd2;
  localparam logic [2:0] ACCUM = 3'd3;
  localparam logic [2:0] STS = 3'd4;
  localparam logic [2:0] GAP = 3'd5;
  localparam logic [2:0] DATA = 3'd6;

  // time base
  a_time_runs :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_systime == $past(sfd_systime) + 40'd1024 || $past(!rst_n))
  else $error("%m: system time did not advance by one cycle");

  // phase order
  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfd_phase != $past(sfd_phase) |->
      sfd_phase == IDLE ||
      ($past(sfd_phase) == IDLE && sfd_phase == SEARCH) ||
      ($past(sfd_phase) == SEARCH && sfd_phase == LOCK) ||
      ($past(sfd_phase) == LOCK && sfd_phase == ACCUM) ||
      ($past(sfd_phase) == ACCUM && (sfd_phase == STS || sfd_phase == SEARCH)) ||
      ($past(sfd_phase) == STS && (sfd_phase == GAP || sfd_phase == DATA)) ||
      ($past(sfd_phase) == GAP && sfd_phase == DATA))
  else $error("%m: phase %0d after %0d", sfd_phase, $past(sfd_phase));

  a_mode_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_phase inside {SEARCH, LOCK, ACCUM} |-> sfd_mf_mode == 2'd1) and
    (sfd_phase inside {STS, GAP} |-> sfd_mf_mode == 2'd2) and
    (sfd_phase == DATA |-> sfd_mf_mode == 2'd3) and
    (sfd_phase == IDLE |-> sfd_mf_mode == 2'd0))
  else $error("%m: matched-filter mode %0d in phase %0d", sfd_mf_mode, sfd_phase);

  // stop requests win within a cycle
  a_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    srst || rrc_abort || rrc_rx_stop |=> sfd_phase == IDLE && !sfd_rx_end && !sfd_end_wait)
  else $error("%m: receive not stopped");

  // pulses and qualifiers
  a_rx_end_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfd_rx_end |-> sfd_phase == IDLE && ($past(sfd_phase) != IDLE || $past(sfd_end_wait)))
  else $error("%m: end of receive outside a receive");

  // the end that waits for the timestamp
  a_wait_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_end_wait |-> sfd_phase == IDLE && !sfd_rx_end)
  else $error("%m: end wait outside IDLE");

  a_wait_starts :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sfd_end_wait) |-> $past(sfd_phase) != IDLE)
  else $error("%m: end wait without a frame");

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sfd_end_wait) |-> ##[1:1033] !sfd_end_wait)
  else $error("%m: end wait past its guard");

  a_wait_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(sfd_end_wait) |-> sfd_rx_end || $past(srst || rrc_abort || rrc_rx_stop))
  else $error("%m: end wait dropped without an end of receive");

  a_commit_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) (sfd_commit |-> sfd_commit_vld) and (sfd_zk_commit |-> sfd_zk_vld))
  else $error("%m: commit without its valid");

  a_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_fp_start |=> !sfd_fp_start) and (sfd_rx_end |=> !sfd_rx_end) and (sfd_ts_vld |=> !sfd_ts_vld) and
    (sfd_sfd_det |=> !sfd_sfd_det))
  else $error("%m: pulse longer than a cycle");

  a_det_to_sts :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
    sfd_sfd_det && !(rrc_abort || rrc_rx_stop) |=> sfd_phase == STS)
  else $error("%m: SFD detection outside the change to STS");

endmodule

bind npl_sfd npl_sfd_chk u_npl_sfd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .rrc_abort     (rrc_abort),
    .rrc_rx_stop   (rrc_rx_stop),
    .sfd_systime   (sfd_systime),
    .sfd_phase     (sfd_phase),
    .sfd_mf_mode   (sfd_mf_mode),
    .sfd_commit_vld(sfd_commit_vld),
    .sfd_commit    (sfd_commit),
    .sfd_zk_vld    (sfd_zk_vld),
    .sfd_zk_commit (sfd_zk_commit),
    .sfd_fp_start  (sfd_fp_start),
    .sfd_rx_end    (sfd_rx_end),
    .sfd_end_wait  (sfd_end_wait),
    .sfd_ts_vld    (sfd_ts_vld),
    .sfd_sfd_det   (sfd_sfd_det)
);
