module npl_pay_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       srst,
    input logic       rrc_abort,
    input logic       tx_pay_start,
    input logic       tx_pay_rd,
    input logic       pay_tx_rdy,
    input logic       pay_tx_bit,
    input logic       pay_tx_last,
    input logic       data_mode,
    input logic       sts_mode,
    input logic       sfd_data_sym,
    input logic       acq_mf_vld,
    input logic [9:0] acq_mf_tap,
    input logic       sym_end,
    input logic       sym_open,
    input logic       soft_vld,
    input logic        loop_on,
    input logic [23:0] loop_theta,
    input logic [23:0] loop_omega,
    input logic        sts_taken,
    input logic [23:0] sts_start,
    input logic       pay_rx_phr_vld,
    input logic       pay_rx_done,
    input logic       acs_end,
    input logic       tb_active
);

  localparam int SOFT_LATENCY = 26;
  localparam int SYMBOL_CYCLES = 16;

  logic phr_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phr_seen <= 1'b0;
    else if (srst || rrc_abort || pay_rx_done) phr_seen <= 1'b0;
    else if (pay_rx_phr_vld) phr_seen <= 1'b1;
  end

  // transmit handshake
  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pay_rd |-> pay_tx_rdy)
  else $error("%m: coded bit popped while none is ready");

  a_last_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pay_tx_last |-> pay_tx_rdy)
  else $error("%m: last flag without a coded bit");

  a_bit_known :
  assert property (@(posedge clk) disable iff (!rst_n) pay_tx_rdy |-> !$isunknown({pay_tx_bit, pay_tx_last}))
  else $error("%m: coded bit unknown");

  a_bit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pay_tx_rdy && !tx_pay_rd && !tx_pay_start && !srst && !rrc_abort) |=>
      pay_tx_rdy && $stable({pay_tx_bit, pay_tx_last}))
  else $error("%m: coded bit changed before it was popped");

  a_end_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_pay_rd && pay_tx_last && !tx_pay_start) |=> !pay_tx_rdy || $past(tx_pay_start))
  else $error("%m: coded bits after the last one");

  // data symbols start on lane 0, or on lane 4 when the STS did
  a_symbol_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (data_mode && acq_mf_vld && sfd_data_sym) |-> (acq_mf_tap[1:0] == 2'b00))
  else $error("%m: data symbol tap %0d puts lag 0 on neither lane 0 nor lane 4", acq_mf_tap);

  // every frame starts outside a symbol, so its first one opens on a mark
  a_frame_starts_closed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(data_mode) |-> !sym_open)
  else $error("%m: DATA phase began with a data symbol still open");

  // one soft bit per data symbol, a fixed time after its last lag
  a_soft_per_symbol :
  assert property (@(posedge clk) disable iff (!rst_n || srst || rrc_abort)
      sym_end |-> ##SOFT_LATENCY soft_vld)
  else $error("%m: data symbol without its soft bit");

  a_soft_from_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_vld |-> $past(sym_end, SOFT_LATENCY))
  else $error("%m: soft bit without a data symbol");

  a_soft_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_vld |=> !soft_vld [* SYMBOL_CYCLES - 1])
  else $error("%m: two soft bits within one data symbol");

  // carrier phase loop, started from the STS when its filter passed the test
  a_loop_starts_at_sts :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(data_mode) |-> (loop_omega == 24'd0) &&
      (loop_theta == ((loop_on && $past(sts_taken) && !$past(srst || rrc_abort)) ? $past(sts_start) : 24'd0)))
  else $error("%m: frame entered DATA with the phase loop at theta %0h, omega %0h", loop_theta, loop_omega);

  a_sts_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sts_mode && !data_mode) |=> !sts_taken && (sts_start == 24'd0))
  else $error("%m: STS start kept outside the STS, GAP and DATA phases");

  a_loop_off_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !loop_on |-> (loop_theta == 24'd0))
  else $error("%m: phase loop turned with KP 0");

  // receive results
  a_done_after_phr :
  assert property (@(posedge clk) disable iff (!rst_n) pay_rx_done |-> phr_seen)
  else $error("%m: receive done without a header");

  a_one_traceback :
  assert property (@(posedge clk) disable iff (!rst_n) acs_end |-> !tb_active)
  else $error("%m: block ended while the previous traceback runs");

endmodule

bind npl_pay npl_pay_chk u_pay_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .rrc_abort     (rrc_abort),
    .tx_pay_start  (tx_pay_start),
    .tx_pay_rd     (tx_pay_rd),
    .pay_tx_rdy    (pay_tx_rdy),
    .pay_tx_bit    (pay_tx_bit),
    .pay_tx_last   (pay_tx_last),
    .data_mode     (data_mode),
    .sts_mode      (sts_mode),
    .sfd_data_sym  (sfd_data_sym),
    .acq_mf_vld    (acq_mf_vld),
    .acq_mf_tap    (acq_mf_tap),
    .sym_end       (u_rake.sym_end),
    .sym_open      (u_rake.open_q),
    .soft_vld      (u_rake.soft_vld),
    .loop_on       (u_rake.loop_on_q),
    .loop_theta    (u_rake.theta_q),
    .loop_omega    (u_rake.omega_q),
    .sts_taken     (u_rake.sts_taken),
    .sts_start     (u_rake.sts_start),
    .pay_rx_phr_vld(pay_rx_phr_vld),
    .pay_rx_done   (pay_rx_done),
    .acs_end       (u_rx.u_vit.acs_end),
    .tb_active     (u_rx.u_vit.tb_active_q)
);
