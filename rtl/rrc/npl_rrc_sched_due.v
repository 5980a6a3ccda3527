module npl_rrc_sched_due #(
    parameter SESSIONS = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // whole cycles only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           39:0] systime,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            9:0] tx_margin,
    input  wire [SESSIONS*40-1:0] arm,
    input  wire [SESSIONS*40-1:0] open,
    input  wire [SESSIONS*40-1:0] close,
    input  wire [SESSIONS*40-1:0] tx_start,
    input  wire [   SESSIONS-1:0] rx,
    output reg  [   SESSIONS-1:0] due_q,
    output reg  [   SESSIONS-1:0] in_time_q,
    output wire [SESSIONS*24-1:0] timeout
);

  `include "npl_defs.vh"

  localparam TS_W = NPL_TS_W;
  localparam TIMEOUT_W = 24;

  // Every session's times are compared with the system time of the next cycle, and the
  // results registered, so that the pick selects flags. The time two cycles ahead is kept
  // in cycles, because systime advances by exactly 1024 a cycle and its low ten bits are
  // zero.
  reg  [NPL_CYC_W-1:0] now_next_q;
  wire [NPL_CYC_W-1:0] margin_cycles = {{(NPL_CYC_W - 10) {1'b0}}, tx_margin};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_next_q <= {NPL_CYC_W{1'b0}};
    end else begin
      now_next_q <= systime[TS_W-1:10] + {{(NPL_CYC_W - 2) {1'b0}}, 2'd2};
    end
  end

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_time
      wire [TS_W-1:0] arm_at = arm[g*TS_W+:TS_W];
      wire [TS_W-1:0] open_at = open[g*TS_W+:TS_W];
      wire [TS_W-1:0] close_at = close[g*TS_W+:TS_W];
      wire [TS_W-1:0] tx_at = tx_start[g*TS_W+:TS_W];
      wire [TS_W-1:0] arm_left = {arm_at[TS_W-1:10] - now_next_q, arm_at[9:0]};
      wire [TS_W-1:0] tx_ahead = {tx_at[TS_W-1:10] - now_next_q, tx_at[9:0]};
      wire [TS_W-1:0] tx_spare = {tx_at[TS_W-1:10] - now_next_q - margin_cycles, tx_at[9:0]};
      wire [TS_W-1:0] rx_left = {close_at[TS_W-1:10] - now_next_q, close_at[9:0]};
      wire [TS_W-1:0] open_left = {open_at[TS_W-1:10] - now_next_q, open_at[9:0]};
      wire [TS_W-1:0] window = open_left[TS_W-1] ? rx_left : close_at - open_at;
      wire due = (arm_left == {TS_W{1'b0}}) | (arm_left[TS_W-1] & (arm_left[TS_W-2:0] != {(TS_W - 1) {1'b0}}));
      wire rx_open = ~rx_left[TS_W-1] & (rx_left != {TS_W{1'b0}});
      wire tx_open = ~tx_ahead[TS_W-1] & ~tx_spare[TS_W-1];
      reg [TIMEOUT_W-1:0] timeout_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          due_q[g] <= 1'b0;
          in_time_q[g] <= 1'b0;
          timeout_q <= {TIMEOUT_W{1'b0}};
        end else begin
          due_q[g] <= due;
          in_time_q[g] <= rx[g] ? rx_open : tx_open;
          timeout_q <= window[TS_W-1] ? 24'd1 : window[33:10];
        end
      end

      assign timeout[g*TIMEOUT_W+:TIMEOUT_W] = timeout_q;
    end
  endgenerate

endmodule
