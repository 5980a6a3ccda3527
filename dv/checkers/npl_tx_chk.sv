module npl_tx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        rrc_abort,
    input logic        rrc_tx_arm,
    input logic        sts_tx_rdy,
    input logic        pay_tx_rdy,
    input logic        tx_sts_rd,
    input logic        tx_pay_rd,
    input logic [15:0] tx_chip,
    input logic        tx_active,
    input logic        tx_busy,
    input logic        tx_done,
    input logic        tx_late,
    input logic        frame_start,
    input logic        frame_running,
    input logic        calc_done
);

  a_silent_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_active |-> tx_chip == '0)
  else $error("%m: chips while tx_active is low");

  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrc_abort |-> ##[1:2] (!tx_active && tx_chip == '0))
  else $error("%m: output still on two cycles after rrc_abort");

  a_srst_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      srst |-> ##[1:2] (!tx_active && tx_chip == '0))
  else $error("%m: output still on two cycles after soft reset");

  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> !tx_active && !frame_running)
  else $error("%m: a frame starts while another is active");

  a_active_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> tx_busy)
  else $error("%m: tx_active without tx_busy");

  a_sts_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_sts_rd |-> sts_tx_rdy)
  else $error("%m: sts pulse read while none is ready");

  a_pay_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pay_rd |-> pay_tx_rdy)
  else $error("%m: coded bit read while none is ready");

  a_arm_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rrc_tx_arm |-> !tx_busy)
  else $error("%m: transmitter armed while busy");

  a_done_or_late :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_done && tx_late))
  else $error("%m: tx_done and tx_late together");

  a_late_no_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tx_late |-> !tx_active && !frame_running)
  else $error("%m: TX_LATE while a frame is on air");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({tx_chip, tx_active, tx_busy, tx_done, tx_late, tx_sts_rd, tx_pay_rd}))
  else $error("%m: unknown transmitter output");

  c_late : cover property (@(posedge clk) disable iff (!rst_n) tx_late);
  c_abort_on_air : cover property (@(posedge clk) disable iff (!rst_n) rrc_abort && tx_active);
  c_calc : cover property (@(posedge clk) disable iff (!rst_n) calc_done);

endmodule

bind npl_tx npl_tx_chk u_tx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .srst         (srst),
    .rrc_abort    (rrc_abort),
    .rrc_tx_arm   (rrc_tx_arm),
    .sts_tx_rdy   (sts_tx_rdy),
    .pay_tx_rdy   (pay_tx_rdy),
    .tx_sts_rd    (tx_sts_rd),
    .tx_pay_rd    (tx_pay_rd),
    .tx_chip      (tx_chip),
    .tx_active    (tx_active),
    .tx_busy      (tx_busy),
    .tx_done      (tx_done),
    .tx_late      (tx_late),
    .frame_start  (gen_start),
    .frame_running(u_gen.section_q != 3'd0),
    .calc_done    (tx_pay_start)
);
