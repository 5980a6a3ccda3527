`timescale 1ns / 1ps

module npl_ppm_target_tb #(
    parameter SESSIONS  = 8,
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6,
    parameter DEPTH     = 16384
) (
    output logic        clk_b,
    input  logic        rst_b_n,
    input  logic        load,
    input  logic        start,
    input  logic [15:0] length,
    output logic        running,
    output logic        done,
    input  logic        psel_b,
    input  logic        penable_b,
    input  logic        pwrite_b,
    input  logic [15:0] paddr_b,
    input  logic [31:0] pwdata_b,
    output logic [31:0] prdata_b,
    output logic        pready_b,
    output logic        pslverr_b,
    output logic        irq_b
);

  localparam LANES = 8;
  localparam RAIL_W = LANES * ADC_WIDTH;

  // The clock is made here so that the simulator never calls into Python on an edge
  // while the samples play.
  initial clk_b = 1'b0;
  always #8 clk_b = ~clk_b;

  // samples written by the test as a hex file, q rail above i rail
  logic [2*RAIL_W-1:0] samples[0:DEPTH-1];

  always @(posedge clk_b) begin
    if (load) $readmemh("samples.hex", samples);
  end

  // playback
  logic [15:0] cycle;
  logic [RAIL_W-1:0] adc_i;
  logic [RAIL_W-1:0] adc_q;

  always @(posedge clk_b or negedge rst_b_n) begin
    if (!rst_b_n) begin
      running <= 1'b0;
      done <= 1'b0;
      cycle <= 16'd0;
      adc_i <= '0;
      adc_q <= '0;
    end else if (start) begin
      running <= 1'b1;
      done <= 1'b0;
      cycle <= 16'd0;
    end else if (running) begin
      adc_i <= samples[cycle][0+:RAIL_W];
      adc_q <= samples[cycle][RAIL_W+:RAIL_W];
      cycle <= cycle + 16'd1;
      if (cycle == length) begin
        running <= 1'b0;
        done <= 1'b1;
      end
    end else begin
      adc_i <= '0;
      adc_q <= '0;
    end
  end

  npl_top #(
      .SESSIONS (SESSIONS),
      .CIR_TAPS (CIR_TAPS),
      .ADC_WIDTH(ADC_WIDTH)
  ) u_b (
      .clk      (clk_b),
      .rst_n    (rst_b_n),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .rx_en    (),
      .rx_gain  (),
      .tx_chip  (),
      .tx_active(),
      .xtal_trim(),
      .psel     (psel_b),
      .penable  (penable_b),
      .pwrite   (pwrite_b),
      .paddr    (paddr_b),
      .pwdata   (pwdata_b),
      .prdata   (prdata_b),
      .pready   (pready_b),
      .pslverr  (pslverr_b),
      .irq      (irq_b)
  );

endmodule
