module npl_fe_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       srst,
    input logic       rrc_rx_on,
    input logic       sfd_frame_active,
    input logic       fe_vld,
    input logic [5:0] fe_gain,
    input logic       fe_clip_evt,
    input logic [3:0] clip_win,
    input logic       agc_en
);

  localparam int VLD_LATENCY = 7;

  // valid follows the receiver enable through the pipeline
  property p_vld_latency;
    @(posedge clk) disable iff (!rst_n || srst)
      ##VLD_LATENCY 1 |-> fe_vld == $past(rrc_rx_on, VLD_LATENCY) || $past(srst, VLD_LATENCY - 1);
  endproperty
  a_vld_latency : assert property (p_vld_latency);

  // gain moves one step at a time and never during a frame
  a_gain_step : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      agc_en && $past(agc_en) |-> fe_gain == $past(fe_gain) || fe_gain == $past(fe_gain) + 6'd1 || fe_gain == $past(fe_gain) - 6'd1);

  a_gain_frozen : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      agc_en && $past(agc_en) && $past(sfd_frame_active) |-> fe_gain == $past(fe_gain));

  // at most one clipping event per window of 2^CLIP_WIN cycles
  int unsigned clip_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || srst) clip_gap <= 32'hFFFF_FFFF;
    else if (fe_clip_evt) clip_gap <= 1;
    else if (clip_gap != 32'hFFFF_FFFF) clip_gap <= clip_gap + 1;
  end

  a_clip_pulse : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      fe_clip_evt |-> clip_gap >= (32'd1 << clip_win));

endmodule

bind npl_fe npl_fe_chk u_npl_fe_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .srst            (srst),
    .rrc_rx_on       (rrc_rx_on),
    .sfd_frame_active(sfd_frame_active),
    .fe_vld          (fe_vld),
    .fe_gain         (fe_gain),
    .fe_clip_evt     (fe_clip_evt),
    .clip_win        (clip_window),
    .agc_en          (agc_en)
);
