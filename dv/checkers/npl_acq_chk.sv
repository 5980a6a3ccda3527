module npl_acq_chk #(
    parameter CIR_TAPS = 1016
) (
    input logic       clk,
    input logic       rst_n,
    input logic       srst,
    input logic       trk_vld,
    input logic [9:0] trk_tap,
    input logic [2:0] sfd_phase,
    input logic [1:0] sfd_mf_mode,
    input logic [6:0] sts_symbols,
    input logic [7:0] sts_count,
    input logic       sts_coef_vld,
    input logic       acq_coef_take,
    input logic       acq_det,
    input logic       acq_mf_vld,
    input logic       long_code,
    input logic       hist_wr,
    input logic       hist_rd,
    input logic [7:0] hist_rd_addr,
    input logic [3:0] hist_wr_slot,
    input logic [6:0] since_edge,
    input logic       sts_start,
    input logic       grid_edge,
    input logic       grid_late,
    input logic       line_vld,
    input logic [9:0] line_tap,
    input logic [10:0] line_period
);

  localparam logic [1:0] MF_OFF = 2'd0;
  localparam logic [1:0] MF_PRE = 2'd1;
  localparam logic [1:0] MF_STS = 2'd2;
  localparam logic [1:0] MF_DATA = 2'd3;
  localparam logic [2:0] PH_SEARCH = 3'd1;
  localparam int S = CIR_TAPS / 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || srst);

  // mode sequence
  a_mode_order :
  assert property ((sfd_mf_mode != $past(sfd_mf_mode)) |->
      (sfd_mf_mode == MF_OFF) || ($past(sfd_mf_mode) == MF_OFF && sfd_mf_mode == MF_PRE) ||
      ($past(sfd_mf_mode) == MF_PRE && sfd_mf_mode == MF_STS) ||
      ($past(sfd_mf_mode) == MF_STS && sfd_mf_mode == MF_DATA))
  else $error("%m: matched-filter mode %0d follows %0d", sfd_mf_mode, $past(sfd_mf_mode));

  // The STS start is the last grid boundary, or at P = 124 the one before it, and must still be in the
  // delay line. A symbol of 124 samples spans at most 16 cycles.
  a_sts_start_in_line :
  assert property ((trk_vld && sts_start && !grid_edge) |-> (since_edge + 1 + (grid_late ? 16 : 0) <= S - 1))
  else $error("%m: STS mode set %0d cycles after the grid boundary", since_edge + 1 + (grid_late ? 16 : 0));

  a_data_in_gap :
  assert property ((sfd_mf_mode == MF_DATA && $past(sfd_mf_mode) == MF_STS) |-> (sts_count >= sts_symbols))
  else $error("%m: data mode set in STS symbol %0d of %0d", sts_count, sts_symbols);

  // coefficient handshake
  a_take_in_sts :
  assert property (acq_coef_take |-> $past(sfd_mf_mode) == MF_STS)
  else $error("%m: coefficients taken outside STS mode");

  // A key error or ZEROIZE clears the coefficients of an operation that is ending before the
  // matched filter leaves STS mode, so a take without them must be followed by the end of the
  // receive within two cycles.
  a_take_ready :
  assert property ((acq_coef_take && !$past(sts_coef_vld)) |-> ##[0:2] (sfd_mf_mode == MF_OFF))
  else $error("%m: STS coefficients taken while not valid");

  // labels within the period of the mode
  a_label_in_period :
  assert property (line_vld |-> ({1'b0, line_tap} < line_period))
  else $error("%m: label %0d past the period %0d", line_tap, line_period);

  // search grid on 4-tap blocks
  a_grid_blocks :
  assert property ((trk_vld && sfd_phase == PH_SEARCH && sfd_mf_mode == MF_PRE) |-> (trk_tap[1:0] == 2'b00))
  else $error("%m: trk_tap %0d is not a multiple of 4 in search", trk_tap);

  // history port
  a_hist_one_access :
  assert property (!(hist_wr && hist_rd))
  else $error("%m: history read and write in one cycle");

  a_hist_read_slot :
  assert property (hist_rd |-> (long_code ? hist_rd_addr[7:6] != hist_wr_slot[1:0] : hist_rd_addr[7:4] != hist_wr_slot))
  else $error("%m: history read of the slot being written");

  // outputs
  a_det_pulse :
  assert property (acq_det |=> !acq_det)
  else $error("%m: acq_det longer than one cycle");

  a_known :
  assert property (!$isunknown({acq_mf_vld, acq_det, acq_coef_take}))
  else $error("%m: control output unknown");

endmodule

bind npl_acq npl_acq_chk #(
    .CIR_TAPS(CIR_TAPS)
) u_acq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .srst         (srst),
    .trk_vld      (trk_vld),
    .trk_tap      (trk_tap),
    .sfd_phase    (sfd_phase),
    .sfd_mf_mode  (sfd_mf_mode),
    .sts_symbols  (cfg_frm[38:32]),
    .sts_count    (u_ctl.sts_count),
    .sts_coef_vld (sts_coef_vld),
    .acq_coef_take(acq_coef_take),
    .acq_det      (acq_det),
    .acq_mf_vld   (acq_mf_vld),
    .long_code    (long_code),
    .hist_wr      (u_hist.wr_vld),
    .hist_rd      (u_hist.ram_rd),
    .hist_rd_addr (u_hist.rd_addr),
    .hist_wr_slot (u_hist.wr_slot),
    .since_edge   (u_ctl.since_edge),
    .sts_start    (u_ctl.sts_start),
    .grid_edge    (u_ctl.grid_edge || u_ctl.grid_tap == 0),
    .grid_late    (u_ctl.grid_late),
    .line_vld     (u_ctl.line_vld),
    .line_tap     (u_ctl.line_tap),
    .line_period  (u_ctl.line_period)
);
