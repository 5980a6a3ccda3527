`timescale 1ns / 100fs

module npl_top_reset_tb;

  localparam ADC_WIDTH = 6;
  localparam HALF_PERIOD_NS = 8.0128;
  localparam RESET_CYCLES = 4;
  localparam CHECKED_CYCLES = 32;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #(HALF_PERIOD_NS) clk = ~clk;

  wire        rx_en;
  wire [5:0]  rx_gain;
  wire [15:0] tx_chip;
  wire        tx_active;
  wire [7:0]  xtal_trim;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  npl_top u_top (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_i    ({ADC_WIDTH * 8{1'b0}}),
      .adc_q    ({ADC_WIDTH * 8{1'b0}}),
      .rx_en    (rx_en),
      .rx_gain  (rx_gain),
      .tx_chip  (tx_chip),
      .tx_active(tx_active),
      .xtal_trim(xtal_trim),
      .psel     (1'b0),
      .penable  (1'b0),
      .pwrite   (1'b0),
      .paddr    (16'h0000),
      .pwdata   (32'h0000_0000),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq)
  );

  wire [66:0] outputs = {rx_en, rx_gain, tx_chip, tx_active, xtal_trim, prdata, pready, pslverr, irq};
  integer cycle;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD_NS / 2) rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (cycle = 0; cycle < CHECKED_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^outputs === 1'bx) $error("outputs %b unknown %0d cycles after the release", outputs, cycle + 2);
    end
    $display("outputs known for %0d cycles after the release", CHECKED_CYCLES);
    $finish;
  end

endmodule
