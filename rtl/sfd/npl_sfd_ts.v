module npl_sfd_ts #(
    parameter TS_W   = 40,
    parameter CYC_W  = 24,
    parameter SUMS_W = 16,
    parameter PPM_W  = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              srst,
    input  wire              go,
    input  wire [  TS_W-1:0] bnd_ts,
    input  wire [       5:0] bnd_chips,
    input  wire [ CYC_W-1:0] bnd_rel_cyc,
    input  wire [SUMS_W-1:0] sum_sigma,
    input  wire [ CYC_W-1:0] sum_cyc,
    input  wire [       7:0] commits,
    input  wire [      10:0] sym_len,
    input  wire [       9:0] fp_tap,
    input  wire [       6:0] fp_frac,
    input  wire [ PPM_W-1:0] ppm,
    input  wire [      19:0] rx_lat,
    input  wire [      15:0] ant_delay,
    output reg               ts_vld,
    output reg  [  TS_W-1:0] ts
);

  // ticks per cycle times 2^-8 ppm, scaled by 2^32
  localparam [14:0] DRIFT_K = 15'd17180;
  localparam DRIFT_SHIFT = 32;
  localparam SLIP_SHIFT = 9;
  localparam CENTER_SHIFT = 16;
  localparam STAGES = 7;

  // the drift interval needs P/16 only, and the centre keeps whole cycles
  wire unused_bits;

  wire [16:0] recip;

  npl_sfd_recip u_recip (
      .count(commits),
      .recip(recip)
  );

  reg [STAGES-1:0] vld;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld    <= {STAGES{1'b0}};
      ts_vld <= 1'b0;
    end else if (srst) begin
      vld    <= {STAGES{1'b0}};
      ts_vld <= 1'b0;
    end else begin
      vld    <= {vld[STAGES-2:0], go};
      ts_vld <= vld[STAGES-1];
    end
  end

  // stage 1: boundary less latency, table lookup
  reg [TS_W-1:0] acc_t1;
  reg [16:0] recip_t1;
  reg signed [TS_W-1:0] fp_ticks_t1;
  reg [5:0] bnd_chips_t1;

  always @(posedge clk) begin
    acc_t1 <= bnd_ts - {{(TS_W - 20) {1'b0}}, rx_lat};
    recip_t1 <= recip;
    fp_ticks_t1 <= $signed(
        {{(TS_W - 17) {1'b0}}, fp_tap, 7'd0}
    ) + $signed(
        {{(TS_W - 7) {fp_frac[6]}}, fp_frac}
    );
    bnd_chips_t1 <= bnd_chips;
  end

  // stage 2: chips from the beat to the boundary, mean products
  reg [TS_W-1:0] acc_t2;
  reg signed [TS_W-1:0] fp_ticks_t2;
  wire signed [SUMS_W+16:0] slip_prod = $signed(sum_sigma) * $signed({1'b0, recip_t1});
  wire [CYC_W+CENTER_SHIFT-1:0] center_prod = sum_cyc * recip_t1;
  reg signed [SUMS_W+16-SLIP_SHIFT:0] mean_slip_t2;
  reg [CYC_W-1:0] center_t2;

  always @(posedge clk) begin
    acc_t2 <= acc_t1 + {{(TS_W - 13) {1'b0}}, bnd_chips_t1, 7'd0};
    fp_ticks_t2 <= fp_ticks_t1;
    mean_slip_t2 <= slip_prod[SUMS_W+16:SLIP_SHIFT];
    center_t2 <= center_prod[CYC_W+CENTER_SHIFT-1:CENTER_SHIFT];
  end

  // stage 3: first path added, drift interval
  reg [TS_W-1:0] acc_t3;
  reg signed [SUMS_W+16-SLIP_SHIFT:0] mean_slip_t3;
  reg signed [CYC_W:0] delta_t3;

  always @(posedge clk) begin
    acc_t3 <= acc_t2 + fp_ticks_t2;
    mean_slip_t3 <= mean_slip_t2;
    delta_t3 <= $signed(
        {1'b0, bnd_rel_cyc}
    ) + $signed(
        {1'b0, {(CYC_W - 7) {1'b0}}, sym_len[10:4]}
    ) - $signed(
        {1'b0, center_t2}
    );
  end

  // stage 4: mean slip added, drift product
  // A positive offset from the tracker means the received chips come early, which shortens the time to
  // the marker, so the product takes the negated offset.
  wire signed [PPM_W:0] late_rate = -$signed({ppm[PPM_W-1], ppm});
  reg [TS_W-1:0] acc_t4;
  reg signed [PPM_W+CYC_W+1:0] drift_a_t4;

  always @(posedge clk) begin
    acc_t4     <= acc_t3 + {{(TS_W - SUMS_W - 17 + SLIP_SHIFT) {mean_slip_t3[SUMS_W+16-SLIP_SHIFT]}}, mean_slip_t3};
    drift_a_t4 <= late_rate * delta_t3;
  end

  // stage 5: drift scaled to ticks
  reg [TS_W-1:0] acc_t5;
  wire signed [PPM_W+CYC_W+17:0] drift_b = drift_a_t4 * $signed({1'b0, DRIFT_K});
  reg signed [PPM_W+CYC_W+17-DRIFT_SHIFT:0] drift_ticks_t5;

  always @(posedge clk) begin
    acc_t5         <= acc_t4;
    drift_ticks_t5 <= drift_b[PPM_W+CYC_W+17:DRIFT_SHIFT];
  end

  // stage 6: drift added
  reg [TS_W-1:0] acc_t6;

  always @(posedge clk) begin
    acc_t6 <= acc_t5 + {{(TS_W - (PPM_W + CYC_W + 18 - DRIFT_SHIFT)) {drift_ticks_t5[PPM_W+CYC_W+17-DRIFT_SHIFT]}},
                        drift_ticks_t5};
  end

  assign unused_bits = &{1'b0, sym_len[3:0], slip_prod[SLIP_SHIFT-1:0], center_prod[CENTER_SHIFT-1:0],
                        drift_b[DRIFT_SHIFT-1:0]};

  // stage 7: antenna delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ts <= {TS_W{1'b0}};
    else if (vld[STAGES-1]) ts <= acc_t6 - {{(TS_W - 16) {1'b0}}, ant_delay};
  end

endmodule
