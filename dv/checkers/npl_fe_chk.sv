module npl_fe_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       srst,
    input logic       rrc_rx_on,
    input logic       sfd_frame_active,
    input logic       fe_vld,
    input logic [5:0] fe_gain,
    input logic       fe_clip_evt,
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

  // clipping event is a single-cycle pulse
  a_clip_pulse : assert property (
    @(posedge clk) disable iff (!rst_n || srst)
      fe_clip_evt |=> !fe_clip_evt);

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
    .agc_en          (agc_en)
);
