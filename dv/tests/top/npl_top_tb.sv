`timescale 1ns / 1fs

module npl_top_tb #(
    parameter SESSIONS  = 8,
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6
) (
    input  logic [63:0]            period_a_as,
    input  logic [63:0]            period_b_as,
    input  logic [63:0]            start_b_as,
    output logic                   clk_a,
    output logic                   clk_b,
    input  logic                   rst_a_n,
    input  logic                   rst_b_n,
    input  logic [ADC_WIDTH*8-1:0] adc_a_i,
    input  logic [ADC_WIDTH*8-1:0] adc_a_q,
    input  logic [ADC_WIDTH*8-1:0] adc_b_i,
    input  logic [ADC_WIDTH*8-1:0] adc_b_q,
    input  logic                   psel_a,
    input  logic                   penable_a,
    input  logic                   pwrite_a,
    input  logic [15:0]            paddr_a,
    input  logic [31:0]            pwdata_a,
    input  logic                   psel_b,
    input  logic                   penable_b,
    input  logic                   pwrite_b,
    input  logic [15:0]            paddr_b,
    input  logic [31:0]            pwdata_b
);

  localparam SYSTIME_W = 40;

  // Edges are scheduled from an absolute edge time in attoseconds, so the rounding of each
  // delay to the 1 fs precision never accumulates into a frequency error.
  // Each generator yields once before it reads its period. Verilator starts the initial
  // blocks before the port values reach the module, so the first read would see the
  // random start value of the port and schedule the first edge seconds later.
  real next_a_ns;
  real next_b_ns;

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

  initial begin
    clk_b = 1'b0;
    #0;
    wait (period_b_as != 0);
    next_b_ns = $realtime + start_b_as * 1.0e-9;
    forever begin
      next_b_ns = next_b_ns + period_b_as * 0.5e-9;
      #(next_b_ns - $realtime) clk_b = ~clk_b;
    end
  end

  // The netlist has neither the parameters nor the net sfd_systime, so on a gate-level run
  // the testbench keeps the time base itself. It clears while rst_n is low and counts from
  // the second edge after the release, as the reset synchronizer lets the block go.
`ifdef NPL_GATE_LEVEL
  `define NPL_TOP_PARAMS
`else
  `define NPL_TOP_PARAMS #(.SESSIONS(SESSIONS), .CIR_TAPS(CIR_TAPS), .ADC_WIDTH(ADC_WIDTH))
`endif

  // instance a
  wire        rx_en_a;
  wire [5:0]  rx_gain_a;
  wire [15:0] tx_chip_a;
  wire        tx_active_a;
  wire [7:0]  xtal_trim_a;
  wire [31:0] prdata_a;
  wire        pready_a;
  wire        pslverr_a;
  wire        irq_a;

  npl_top `NPL_TOP_PARAMS u_a (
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

  // instance b
  wire        rx_en_b;
  wire [5:0]  rx_gain_b;
  wire [15:0] tx_chip_b;
  wire        tx_active_b;
  wire [7:0]  xtal_trim_b;
  wire [31:0] prdata_b;
  wire        pready_b;
  wire        pslverr_b;
  wire        irq_b;

  npl_top `NPL_TOP_PARAMS u_b (
      .clk      (clk_b),
      .rst_n    (rst_b_n),
      .adc_i    (adc_b_i),
      .adc_q    (adc_b_q),
      .rx_en    (rx_en_b),
      .rx_gain  (rx_gain_b),
      .tx_chip  (tx_chip_b),
      .tx_active(tx_active_b),
      .xtal_trim(xtal_trim_b),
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

  `undef NPL_TOP_PARAMS

`ifdef NPL_GATE_LEVEL
  localparam TICKS_PER_CYCLE = 1024;

  reg [1:0] release_a;
  reg [1:0] release_b;
  reg [SYSTIME_W-1:0] systime_a;
  reg [SYSTIME_W-1:0] systime_b;

  always @(posedge clk_a or negedge rst_a_n) begin
    if (!rst_a_n) release_a <= 2'b00;
    else release_a <= {release_a[0], 1'b1};
  end

  always @(posedge clk_a or negedge release_a[1]) begin
    if (!release_a[1]) systime_a <= {SYSTIME_W{1'b0}};
    else systime_a <= systime_a + TICKS_PER_CYCLE;
  end

  always @(posedge clk_b or negedge rst_b_n) begin
    if (!rst_b_n) release_b <= 2'b00;
    else release_b <= {release_b[0], 1'b1};
  end

  always @(posedge clk_b or negedge release_b[1]) begin
    if (!release_b[1]) systime_b <= {SYSTIME_W{1'b0}};
    else systime_b <= systime_b + TICKS_PER_CYCLE;
  end
`else
  wire [SYSTIME_W-1:0] systime_a = u_a.sfd_systime;
  wire [SYSTIME_W-1:0] systime_b = u_b.sfd_systime;
`endif

  // what the radio bench reads after each rising edge, in one word per instance
  wire [SYSTIME_W+22:0] radio_a = {systime_a, rx_gain_a, tx_active_a, tx_chip_a};
  wire [SYSTIME_W+22:0] radio_b = {systime_b, rx_gain_b, tx_active_b, tx_chip_b};

endmodule
