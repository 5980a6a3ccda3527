`timescale 1ns / 1fs

module npl_gl_tb #(
    parameter ADC_WIDTH = 6
) (
    input  logic [63:0]            period_a_as,
    output logic                   clk_a,
    input  logic                   rst_a_n,
    input  logic [ADC_WIDTH*8-1:0] adc_a_i,
    input  logic [ADC_WIDTH*8-1:0] adc_a_q,
    input  logic                   psel_a,
    input  logic                   penable_a,
    input  logic                   pwrite_a,
    input  logic [15:0]            paddr_a,
    input  logic [31:0]            pwdata_a
);

  localparam SYSTIME_W = 40;
  localparam TICKS_PER_CYCLE = 1024;

  // edges from an absolute time in attoseconds, as in the two-instance bench
  real next_a_ns;

  initial begin
    clk_a = 1'b0;
    #0;
    wait (period_a_as != 0);
    next_a_ns = $realtime;
    forever begin
      next_a_ns = next_a_ns + period_a_as * 0.5e-9;
      #(next_a_ns - $realtime) clk_a = ~clk_a;
    end
  end

  wire        rx_en_a;
  wire [5:0]  rx_gain_a;
  wire [15:0] tx_chip_a;
  wire        tx_active_a;
  wire [7:0]  xtal_trim_a;
  wire [31:0] prdata_a;
  wire        pready_a;
  wire        pslverr_a;
  wire        irq_a;

  npl_top u_a (
      .clk      (clk_a),
      .rst_n    (rst_a_n),
      .adc_i    (adc_a_i),
      .adc_q    (adc_a_q),
      .rx_en    (rx_en_a),
      .rx_gain  (rx_gain_a),
      .tx_chip  (tx_chip_a),
      .tx_active(tx_active_a),
      .xtal_trim(xtal_trim_a),
      .psel     (psel_a),
      .penable  (penable_a),
      .pwrite   (pwrite_a),
      .paddr    (paddr_a),
      .pwdata   (pwdata_a),
      .prdata   (prdata_a),
      .pready   (pready_a),
      .pslverr  (pslverr_a),
      .irq      (irq_a)
  );

  // The netlist has no net for the system time, so the bench keeps its own copy. It clears
  // while rst_n is low and counts from the second edge after the release, as the reset
  // synchronizer lets the block go.
  reg [1:0] release_a;
  reg [SYSTIME_W-1:0] systime_a;

  always @(posedge clk_a or negedge rst_a_n) begin
    if (!rst_a_n) release_a <= 2'b00;
    else release_a <= {release_a[0], 1'b1};
  end

  always @(posedge clk_a or negedge release_a[1]) begin
    if (!release_a[1]) systime_a <= {SYSTIME_W{1'b0}};
    else systime_a <= systime_a + TICKS_PER_CYCLE;
  end

  wire [SYSTIME_W+22:0] radio_a = {systime_a, rx_gain_a, tx_active_a, tx_chip_a};

endmodule
