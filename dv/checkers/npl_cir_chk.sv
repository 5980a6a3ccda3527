module npl_cir_chk #(
    parameter CIR_TAPS = 1016
) (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic [ 2:0] sfd_phase,
    input logic        acq_mf_vld,
    input logic [ 9:0] acq_mf_tap,
    input logic [10:0] sym_len,
    input logic        sfd_commit_vld,
    input logic        fp_cir_rd,
    input logic        fp_cir_bank,
    input logic        fp_busy,
    input logic        hif_cir_rd,
    input logic        cir_fp_rvld,
    input logic        cir_hif_rvld,
    input logic        cir_d_vld,
    input logic [ 1:0] cir_busy
);

  // symbols start on lane 0 or lane 4 in preamble mode
  a_block_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
    acq_mf_vld && (sfd_phase inside {3'd1, 3'd3}) |-> acq_mf_tap[1:0] == 2'b00)
  else $error("%m: correlator beat at tap %0d is not on a 4-tap block", acq_mf_tap);

  // the commit of a symbol comes before its tail taps, which are written in place
  a_commit_before_tail :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
    sfd_commit_vld && acq_mf_vld && sfd_phase == 3'd3 |-> {1'b0, acq_mf_tap} + 11'd8 + 11'd48 <= sym_len)
  else $error("%m: commit at tap %0d, inside the tail of the symbol", acq_mf_tap);

  // read ports answer three cycles later
  a_fp_latency :
  assert property (@(posedge clk) disable iff (!rst_n || srst) fp_cir_rd |-> ##3 cir_fp_rvld)
  else $error("%m: first-path read not answered");

  a_hif_latency :
  assert property (@(posedge clk) disable iff (!rst_n || srst) hif_cir_rd |-> ##3 cir_hif_rvld)
  else $error("%m: host read not answered");

  a_fp_owns :
  assert property (@(posedge clk) disable iff (!rst_n || srst) fp_cir_rd |-> fp_busy)
  else $error("%m: first-path read without a run");

  // the search statistic ends within the pipeline depth of the end of the search
  logic [3:0] since_search;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_search <= 4'hF;
    else if (sfd_phase == 3'd1) since_search <= 4'd0;
    else if (since_search != 4'hF) since_search <= since_search + 4'd1;
  end

  a_search_stream :
  assert property (@(posedge clk) disable iff (!rst_n || srst) cir_d_vld |-> since_search <= 4'd9)
  else $error("%m: search statistic outside the search");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cir_busy, cir_fp_rvld, cir_hif_rvld, cir_d_vld}
  ))
  else $error("%m: control output unknown");

endmodule

bind npl_cir npl_cir_chk #(
    .CIR_TAPS(CIR_TAPS)
) u_npl_cir_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .sfd_phase     (sfd_phase),
    .acq_mf_vld    (acq_mf_vld),
    .acq_mf_tap    (acq_mf_tap),
    .sym_len       (sym_len),
    .sfd_commit_vld(sfd_commit_vld),
    .fp_cir_rd     (fp_cir_rd),
    .fp_cir_bank   (fp_cir_bank),
    .fp_busy       (fp_busy),
    .hif_cir_rd    (hif_cir_rd),
    .cir_fp_rvld   (cir_fp_rvld),
    .cir_hif_rvld  (cir_hif_rvld),
    .cir_d_vld     (cir_d_vld),
    .cir_busy      (cir_busy)
);
