module npl_fp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       srst,
    input logic       rrc_abort,
    input logic       sfd_fp_start,
    input logic       fp_cir_rd,
    input logic       fp_busy,
    input logic       fp_done,
    input logic [4:0] fp_rake_n
);

  // Registers hold no defined value before the first reset, which a random start state shows at time 0.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n) reset_seen <= 1'b1;

  // one run at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || srst || rrc_abort) sfd_fp_start |-> !fp_busy)
  else $error("%m: run requested while one is in progress");

  a_reads_in_run :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || srst || rrc_abort) fp_cir_rd |-> fp_busy)
  else $error("%m: CIR read outside a run");

  a_done_ends_run :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || srst || rrc_abort) fp_done |-> !fp_busy ##1 !fp_done)
  else $error("%m: done while busy or longer than a cycle");

  // a run ends within its stated length, the STS run reading at most every row three times
  a_run_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || srst || rrc_abort) sfd_fp_start |-> ##[1:1200] fp_done)
  else $error("%m: run did not finish");

  // an abort or soft reset ends the run in the next cycle, with no read and no result after it
  a_stop_ends_run :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (srst || rrc_abort) |=> !fp_busy && !fp_cir_rd && !fp_done)
  else $error("%m: run continued after an abort or soft reset");

  a_fingers :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_rake_n <= 5'd16)
  else $error("%m: %0d rake fingers", fp_rake_n);

  a_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !$isunknown({fp_busy, fp_done, fp_cir_rd}))
  else $error("%m: control output unknown");

endmodule

bind npl_fp npl_fp_chk u_npl_fp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .srst        (srst),
    .rrc_abort   (rrc_abort),
    .sfd_fp_start(sfd_fp_start),
    .fp_cir_rd   (fp_cir_rd),
    .fp_busy     (fp_busy),
    .fp_done     (fp_done),
    .fp_rake_n   (fp_rake_n)
);
