module npl_trk_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       srst,
    input logic [9:0] period,
    input logic       locked,
    input logic       align,
    input logic       in_vld,
    input logic [6:0] fill,
    input logic       trk_vld,
    input logic [9:0] trk_tap,
    input logic       trk_slip,
    input logic       trk_lock,
    input logic       trk_ppm_vld,
    input logic       trk_ppm_full,
    input logic [1:0] trk_ppm_src,
    input logic       frame_active,
    input logic       load_pending,
    input logic [7:0] trk_trim,
    input logic [7:0] trim_min,
    input logic [7:0] trim_max,
    input logic [7:0] trim_step,
    input logic       adjust_vld,
    input logic       fine_stage,
    input logic [3:0] ring_count
);

  logic [9:0] last_tap;
  logic       last_locked;
  logic [2:0] lane_mask;

  assign lane_mask = period[2] ? 3'b011 : 3'b111;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tap    <= '0;
      last_locked <= 1'b0;
    end else if (trk_vld) begin
      last_tap    <= trk_tap;
      last_locked <= locked;
    end else if (!locked) begin
      last_locked <= 1'b0;
    end
  end

  // symbol starts land on lane 0, or lanes 0 and 4 when P/4 is odd
  a_lane : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      locked && trk_vld |-> (trk_tap[2:0] & lane_mask) == 3'd0);

  // after the realignment the grid only advances, slips included
  a_grid : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      locked && trk_vld && last_locked && !align |->
        trk_tap == ((last_tap + 10'd8 >= period) ? last_tap + 10'd8 - period : last_tap + 10'd8));

  // a slip moves the stream by one sample at most
  a_slip_step : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      locked && $past(locked) && !$past(align) |-> ((fill - $past(fill)) & 7'd7) inside {7'd0, 7'd1, 7'd7});

  a_slip_locked : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_slip |-> locked);

  // one empty cycle per eight net drops, never two in a row
  a_vld_gap : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      locked && $past(locked) && $past(in_vld) && $past(in_vld, 2) && !trk_vld && !$past(align) && !$past(align, 2) |->
        $past(trk_vld));

  a_vld_unlocked : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      !locked && !$past(locked) && $past(in_vld) |-> trk_vld);

  // lock and ppm are single-cycle pulses
  a_lock_pulse : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_lock |=> !trk_lock);

  a_ppm_pulse : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_ppm_vld |=> !trk_ppm_vld);

  // the full-fit flag changes only with an estimate, and nothing follows a full estimate in one receive
  a_full_with_ppm : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_ppm_full != $past(trk_ppm_full) |-> trk_ppm_vld || !trk_ppm_full);

  a_full_last : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_ppm_full && $past(trk_ppm_full) |-> !trk_ppm_vld);

  // the estimate names its source, and a full fit is a fit
  a_ppm_src_legal : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_ppm_vld |-> trk_ppm_src != 2'd3 && (!trk_ppm_full || trk_ppm_src == 2'd2));

  // the trim moves only between frames, into the pull range, and an update by at most TRIM_STEP
  a_trim_between_frames : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_trim != $past(trk_trim) |-> !$past(frame_active));

  a_trim_in_range : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_trim != $past(trk_trim) |-> trk_trim >= $past(trim_min) && trk_trim <= $past(trim_max));

  a_trim_step : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      trk_trim != $past(trk_trim) && !$past(load_pending) && $past(trk_trim) >= $past(trim_min)
        && $past(trk_trim) <= $past(trim_max) |->
        ((trk_trim > $past(trk_trim)) ? trk_trim - $past(trk_trim) : $past(trk_trim) - trk_trim) <= $past(trim_step));

  // no fine pair straddles a timing correction
  a_ring_cleared : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      adjust_vld && fine_stage |=> ring_count == 4'd0);

endmodule

bind npl_trk npl_trk_chk u_npl_trk_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .srst       (srst),
    .period     (period),
    .locked     (locked),
    .align      (u_align.align_now),
    .in_vld     (u_align.in_vld),
    .fill       (fill),
    .trk_vld    (trk_vld),
    .trk_tap    (trk_tap),
    .trk_slip   (trk_slip),
    .trk_lock   (trk_lock),
    .trk_ppm_vld(trk_ppm_vld),
    .trk_ppm_full(trk_ppm_full),
    .trk_ppm_src(trk_ppm_src),
    .frame_active(frame_active),
    .load_pending(u_trim.load_pending),
    .trk_trim(trk_trim),
    .trim_min(trim_min),
    .trim_max(trim_max),
    .trim_step(trim_step),
    .adjust_vld(adjust_vld),
    .fine_stage(u_est.mode == 2'd1),
    .ring_count(u_est.u_fine.ring_count)
);
