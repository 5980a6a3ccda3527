module npl_fe (
    clk,
    rst_n,
    srst,
    cfg,
    adc_i,
    adc_q,
    rrc_rx_on,
    sfd_frame_active,
    fe_vld,
    fe_i,
    fe_q,
    fe_gain,
    fe_clip_evt,
    fe_stat
);

  parameter ADC_WIDTH = 6;

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_fe_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [ADC_WIDTH*8-1:0] adc_i;
  input wire [ADC_WIDTH*8-1:0] adc_q;
  input wire rrc_rx_on;
  input wire sfd_frame_active;
  output reg fe_vld;
  output reg [NPL_LANES*NPL_FE_W-1:0] fe_i;
  output reg [NPL_LANES*NPL_FE_W-1:0] fe_q;
  output wire [NPL_GAIN_W-1:0] fe_gain;
  output wire fe_clip_evt;
  output wire [NPL_STS_BITS-1:0] fe_stat;
  localparam LANES = NPL_LANES;
  localparam SCALE = NPL_FE_W - ADC_WIDTH;
  localparam DC_FRAC = 4;
  localparam LEVEL_W = NPL_FE_W + DC_FRAC;
  localparam [LEVEL_W:0] DC_HALF = 1 << (DC_FRAC - 1);
  localparam DIFF_W = NPL_FE_W + 1;
  localparam NOTCH_W = DIFF_W + 1;
  localparam VLD_DELAY = 5;

  integer                   lane;

  // configuration
  wire                      dc_en = cfg[NPL_FE_DC_EN];
  wire                      notch_en = cfg[NPL_FE_NOTCH_EN];
  wire                      agc_en = cfg[NPL_FE_AGC_EN];
  wire    [            3:0] dc_block = cfg[NPL_FE_DC_BLOCK_LSB+:NPL_FE_DC_BLOCK_W];
  wire    [            3:0] dc_leak = cfg[NPL_FE_DC_LEAK_LSB+:NPL_FE_DC_LEAK_W];
  wire    [            3:0] notch_block = cfg[NPL_FE_NOTCH_BLOCK_LSB+:NPL_FE_NOTCH_BLOCK_W];
  wire    [            3:0] notch_mu = cfg[NPL_FE_NOTCH_MU_LSB+:NPL_FE_NOTCH_MU_W];
  wire    [            4:0] notch_kf = cfg[NPL_FE_NOTCH_KF_LSB+:NPL_FE_NOTCH_KF_W];
  wire    [            5:0] notch_min = cfg[NPL_FE_NOTCH_MIN_LSB+:NPL_FE_NOTCH_MIN_W];
  wire    [           19:0] notch_freq = cfg[NPL_FE_NOTCH_FREQ_LSB+:NPL_FE_NOTCH_FREQ_W];
  wire    [            3:0] clip_window = cfg[NPL_FE_CLIP_WIN_LSB+:NPL_FE_CLIP_WIN_W];
  wire    [           15:0] clip_threshold = cfg[NPL_FE_CLIP_THR_LSB+:NPL_FE_CLIP_THR_W];
  wire    [           15:0] power_high = cfg[NPL_FE_PWR_HIGH_LSB+:NPL_FE_PWR_W];
  wire    [           15:0] power_low = cfg[NPL_FE_PWR_LOW_LSB+:NPL_FE_PWR_W];
  wire    [            5:0] gain_init = cfg[NPL_FE_GAIN_INIT_LSB+:NPL_GAIN_W];
  wire    [            5:0] gain_min = cfg[NPL_FE_GAIN_MIN_LSB+:NPL_GAIN_W];
  wire    [            5:0] gain_max = cfg[NPL_FE_GAIN_MAX_LSB+:NPL_GAIN_W];
  wire    [            3:0] agc_window = cfg[NPL_FE_AGC_WIN_LSB+:NPL_FE_AGC_WIN_W];

  // converter input
  reg     [ADC_WIDTH*8-1:0] adc_i_s0;
  reg     [ADC_WIDTH*8-1:0] adc_q_s0;
  reg                       rx_on_s0;

  always @(posedge clk) begin
    adc_i_s0 <= adc_i;
    adc_q_s0 <= adc_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_on_s0 <= 1'b0;
    end else if (srst) begin
      rx_on_s0 <= 1'b0;
    end else begin
      rx_on_s0 <= rrc_rx_on;
    end
  end

  wire [LANES*NPL_FE_W-1:0] wide_i;
  wire [LANES*NPL_FE_W-1:0] wide_q;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_scale
      assign wide_i[g*NPL_FE_W+:NPL_FE_W] = {adc_i_s0[g*ADC_WIDTH+:ADC_WIDTH], {SCALE{1'b0}}};
      assign wide_q[g*NPL_FE_W+:NPL_FE_W] = {adc_q_s0[g*ADC_WIDTH+:ADC_WIDTH], {SCALE{1'b0}}};
    end
  endgenerate

  // dc removal
  wire [LEVEL_W-1:0] dc_i;
  wire [LEVEL_W-1:0] dc_q;

  npl_fe_dc #(
      .SAMPLE_W(NPL_FE_W),
      .LANES   (LANES),
      .FRAC_W  (DC_FRAC)
  ) u_dc_i (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .enable    (dc_en),
      .update    (rx_on_s0),
      .block_log2(dc_block),
      .leak_shift(dc_leak),
      .sample    (wide_i),
      .level     (dc_i)
  );

  npl_fe_dc #(
      .SAMPLE_W(NPL_FE_W),
      .LANES   (LANES),
      .FRAC_W  (DC_FRAC)
  ) u_dc_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .enable    (dc_en),
      .update    (rx_on_s0),
      .block_log2(dc_block),
      .leak_shift(dc_leak),
      .sample    (wide_q),
      .level     (dc_q)
  );

  // round the levels to whole samples
  wire signed [LEVEL_W:0] dc_i_sum = {dc_i[LEVEL_W-1], dc_i} + DC_HALF;
  wire signed [LEVEL_W:0] dc_q_sum = {dc_q[LEVEL_W-1], dc_q} + DC_HALF;
  wire signed [NPL_FE_W:0] dc_i_round = dc_i_sum[LEVEL_W:DC_FRAC];
  wire signed [NPL_FE_W:0] dc_q_round = dc_q_sum[LEVEL_W:DC_FRAC];
  reg [LANES*DIFF_W-1:0] diff_i_s1;
  reg [LANES*DIFF_W-1:0] diff_q_s1;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      diff_i_s1[lane*DIFF_W+:DIFF_W] <= $signed(wide_i[lane*NPL_FE_W+:NPL_FE_W]) - dc_i_round;
      diff_q_s1[lane*DIFF_W+:DIFF_W] <= $signed(wide_q[lane*NPL_FE_W+:NPL_FE_W]) - dc_q_round;
    end
  end

  // tone canceller
  wire [LANES*NOTCH_W-1:0] notch_i;
  wire [LANES*NOTCH_W-1:0] notch_q;
  wire [             19:0] notch_freq_now;
  wire [              7:0] notch_mag;

  npl_fe_notch #(
      .LANES   (LANES),
      .SAMPLE_W(DIFF_W)
  ) u_notch (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .enable    (notch_en),
      .update    (rx_on_s0),
      .block_log2(notch_block),
      .mu_shift  (notch_mu),
      .freq_shift(notch_kf),
      .lock_min  (notch_min),
      .freq_init (notch_freq),
      .in_i      (diff_i_s1),
      .in_q      (diff_q_s1),
      .out_i     (notch_i),
      .out_q     (notch_q),
      .freq      (notch_freq_now),
      .amp_mag   (notch_mag)
  );

  // output, saturated to the lane width
  function [NPL_FE_W-1:0] saturate;
    input [NOTCH_W-1:0] value;

    begin
      if (value[NOTCH_W-1] && !(&value[NOTCH_W-2:NPL_FE_W-1])) begin
        saturate = {1'b1, {(NPL_FE_W - 1) {1'b0}}};
      end else if (!value[NOTCH_W-1] && (|value[NOTCH_W-2:NPL_FE_W-1])) begin
        saturate = {1'b0, {(NPL_FE_W - 1) {1'b1}}};
      end else begin
        saturate = value[NPL_FE_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fe_i[lane*NPL_FE_W+:NPL_FE_W] <= saturate(notch_i[lane*NOTCH_W+:NOTCH_W]);
      fe_q[lane*NPL_FE_W+:NPL_FE_W] <= saturate(notch_q[lane*NOTCH_W+:NOTCH_W]);
    end
  end

  reg [VLD_DELAY-1:0] vld_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_pipe <= {VLD_DELAY{1'b0}};
      fe_vld   <= 1'b0;
    end else if (srst) begin
      vld_pipe <= {VLD_DELAY{1'b0}};
      fe_vld   <= 1'b0;
    end else begin
      vld_pipe <= {vld_pipe[VLD_DELAY-2:0], rx_on_s0};
      fe_vld   <= vld_pipe[VLD_DELAY-1];
    end
  end

  // clipping
  wire [15:0] clip_count;
  wire [15:0] clip_windows;

  npl_fe_clip #(
      .ADC_WIDTH(ADC_WIDTH),
      .LANES    (LANES)
  ) u_clip (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .enable      (rx_on_s0),
      .window_log2 (clip_window),
      .threshold   (clip_threshold),
      .adc_i       (adc_i_s0),
      .adc_q       (adc_q_s0),
      .clip_evt    (fe_clip_evt),
      .clip_count  (clip_count),
      .clip_windows(clip_windows)
  );

  // gain code
  wire [15:0] power_mean;

  npl_fe_agc #(
      .ADC_WIDTH(ADC_WIDTH),
      .LANES    (LANES),
      .GAIN_W   (NPL_GAIN_W)
  ) u_agc (
      .clk        (clk),
      .rst_n      (rst_n),
      .srst       (srst),
      .enable     (agc_en),
      .measure    (rx_on_s0),
      .freeze     (sfd_frame_active),
      .window_log2(agc_window),
      .power_high (power_high),
      .power_low  (power_low),
      .gain_init  (gain_init),
      .gain_min   (gain_min),
      .gain_max   (gain_max),
      .adc_i      (adc_i_s0),
      .adc_q      (adc_q_s0),
      .gain       (fe_gain),
      .power_mean (power_mean)
  );

  // status
  assign fe_stat[31:0] = {clip_windows, clip_count};
  assign fe_stat[63:32] = {power_mean, 10'd0, fe_gain};
  assign fe_stat[95:64] = {
    {(16 - LEVEL_W) {dc_q[LEVEL_W-1]}}, dc_q, {(16 - LEVEL_W) {dc_i[LEVEL_W-1]}}, dc_i
  };
  assign fe_stat[127:96] = {notch_mag, 4'd0, notch_freq_now};

endmodule
