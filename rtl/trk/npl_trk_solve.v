module npl_trk_solve (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        restart,
    input  wire        go,
    input  wire        final_fit,
    input  wire [ 8:0] fit_count,
    input  wire [15:0] fit_sum_x,
    input  wire [23:0] fit_sum_xx,
    input  wire        fit_done,
    input  wire [49:0] fit_slope,
    input  wire [ 7:0] newest_index,
    input  wire [11:0] extrap_index,
    input  wire [13:0] step_samples,
    input  wire [ 8:0] half_symbol,
    input  wire [16:0] recip_mant,
    input  wire [ 4:0] recip_shift,
    input  wire [ 2:0] spread_log2,
    input  wire [67:0] mul_p,
    output reg  [49:0] mul_a,
    output reg  [17:0] mul_b,
    output wire        owns,
    output wire        recip_fit,
    output wire        solve_go,
    output reg         adjust_go,
    output reg  [33:0] adjust_y,
    output reg  [41:0] adjust_xy,
    output wire [17:0] adjust_slope,
    output reg  [11:0] adjust_reach,
    output reg  [15:0] adjust_move,
    output reg         adjust_large,
    output reg         done,
    output reg  [23:0] freq_step,
    output reg  [31:0] phase_step,
    output reg  [31:0] slope_report
);

  localparam MUL_A_W = 50;
  localparam MUL_B_W = 18;
  localparam PROD_W = 68;
  localparam SY_W = 34;
  localparam SXY_W = 42;
  // A step is clamped to 1/8 turn a symbol so its slope fits the 18-bit operand. The lock leaves far less.
  localparam signed [MUL_A_W-1:0] STEP_LIMIT = 50'sd131071;

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_WAIT = 5'd1;
  localparam [4:0] S_SOLVE = 5'd2;
  localparam [4:0] S_SLOPE = 5'd3;
  localparam [4:0] S_FREQ = 5'd4;
  localparam [4:0] S_CENTRE = 5'd5;
  localparam [4:0] S_OFFSET = 5'd6;
  localparam [4:0] S_SHIFT = 5'd7;
  localparam [4:0] S_PHASE = 5'd8;
  localparam [4:0] S_STEP_X = 5'd9;
  localparam [4:0] S_STEP_S = 5'd10;
  localparam [4:0] S_STEP_Y = 5'd11;
  localparam [4:0] S_STEP_XY = 5'd12;
  localparam [4:0] S_STEP_T = 5'd13;
  localparam [4:0] S_START = 5'd14;
  localparam [4:0] S_STEP_Q = 5'd15;
  localparam [4:0] S_STEP_G = 5'd16;
  localparam [4:0] S_STEP_M = 5'd17;

  reg [4:0] state;
  reg [4:0] resume;
  reg [5:0] mul_shift;
  reg final_run;
  reg signed [MUL_A_W-1:0] slope;
  reg [19:0] offset;
  reg signed [17:0] delta_y;
  reg signed [25:0] delta_xy;
  reg signed [SY_W-1:0] shift_sum;
  // A phase jump of 1/16 turn or more at the load spreads the window across it too far for its mean phase.
  localparam [31:0] JUMP_LIMIT = 32'h1000_0000;

  wire signed [PROD_W-1:0] product = $signed(mul_p) >>> mul_shift;
  wire signed [MUL_A_W-1:0] fit_value = $signed(fit_slope);
  wire signed [MUL_A_W-1:0] step_slope = (fit_value > STEP_LIMIT) ? STEP_LIMIT
                                       : (fit_value < -STEP_LIMIT) ? -STEP_LIMIT : fit_value;
  wire signed [MUL_B_W-1:0] slope_b = slope[MUL_B_W-1:0];
  wire signed [PROD_W-1:0] moved = $signed(mul_p) >>> 4;
  wire [31:0] jump = phase_step[31] ? -phase_step : phase_step;
  // The oscillator adds the phase a cycle before it takes the frequency, so the reach ends 8 samples earlier.
  reg  [13:0] load_samples;
  wire [14:0] reach_samples = {1'b0, load_samples} - 15'd8 + {6'd0, half_symbol};
  wire [11:0] reach_now = |product[PROD_W-1:12] ? 12'hFFF : product[11:0];

  assign adjust_slope = slope_b;

  assign owns      = (state != S_IDLE);
  assign recip_fit = (state == S_CENTRE) || (state == S_SHIFT);
  assign solve_go  = (state == S_SOLVE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= S_IDLE;
      resume       <= S_IDLE;
      mul_shift    <= 6'd0;
      mul_a        <= {MUL_A_W{1'b0}};
      mul_b        <= {MUL_B_W{1'b0}};
      final_run    <= 1'b0;
      slope        <= {MUL_A_W{1'b0}};
      offset       <= 20'd0;
      delta_y      <= 18'd0;
      delta_xy     <= 26'd0;
      shift_sum    <= {SY_W{1'b0}};
      adjust_go    <= 1'b0;
      adjust_y     <= {SY_W{1'b0}};
      adjust_xy    <= {SXY_W{1'b0}};
      adjust_reach <= 12'd0;
      adjust_move  <= 16'd0;
      load_samples <= 14'd0;
      adjust_large <= 1'b0;
      done         <= 1'b0;
      freq_step    <= 24'd0;
      phase_step   <= 32'd0;
      slope_report <= 32'd0;
    end else if (clear) begin
      state     <= S_IDLE;
      adjust_go <= 1'b0;
      done      <= 1'b0;
      shift_sum <= {SY_W{1'b0}};
    end else begin
      adjust_go <= 1'b0;
      done      <= 1'b0;
      if (restart) begin
        shift_sum <= {SY_W{1'b0}};
      end

      case (state)
        S_IDLE: begin
          if (go) begin
            final_run <= final_fit;
            mul_a     <= {{(MUL_A_W - 24) {1'b0}}, fit_sum_xx};
            mul_b     <= {9'd0, fit_count};
            state     <= S_START;
          end
        end

        // the fit's first product, N Sxx, forms here
        S_START: begin
          state <= S_SOLVE;
        end

        S_WAIT: begin
          state <= resume;
        end

        S_SOLVE: begin
          if (fit_done) begin
            state <= S_SLOPE;
          end
        end

        // slope in 2^-20 turn a symbol, then as an oscillator word
        S_SLOPE: begin
          slope        <= final_run ? fit_value : step_slope;
          slope_report <= final_run ? fit_slope[31:0] : step_slope[31:0];
          mul_a        <= (final_run ? fit_value : step_slope) <<< 12;
          mul_b        <= {1'b0, recip_mant};
          mul_shift    <= {1'b0, recip_shift} + {3'd0, spread_log2};
          resume       <= S_FREQ;
          state        <= S_WAIT;
        end

        S_FREQ: begin
          freq_step <= product[23:0];
          mul_shift <= 6'd0;
          if (final_run) begin
            mul_a  <= {{(MUL_A_W - 12) {1'b0}}, extrap_index};
            mul_b  <= {9'd0, fit_count};
            resume <= S_CENTRE;
          end else begin
            mul_a  <= {{(MUL_A_W - 9) {1'b0}}, fit_count};
            mul_b  <= {10'd0, newest_index};
            resume <= S_STEP_X;
          end
          state <= S_WAIT;
        end

        // distance from the centre of the fit to the extrapolation point, 2^-4 symbol
        S_CENTRE: begin
          mul_a     <= mul_p[MUL_A_W-1:0] - {{(MUL_A_W - 16) {1'b0}}, fit_sum_x};
          mul_b     <= {1'b0, recip_mant};
          mul_shift <= {1'b0, recip_shift} - 6'd4;
          resume    <= S_OFFSET;
          state     <= S_WAIT;
        end

        S_OFFSET: begin
          mul_a     <= slope;
          mul_b     <= product[MUL_B_W-1:0];
          mul_shift <= 6'd4;
          resume    <= S_SHIFT;
          state     <= S_WAIT;
        end

        // mean offset of the measured phases from the line of the last step, 2^-20 turn
        S_SHIFT: begin
          offset    <= product[19:0];
          mul_a     <= {{(MUL_A_W - SY_W) {shift_sum[SY_W-1]}}, shift_sum};
          mul_b     <= {1'b0, recip_mant};
          mul_shift <= {1'b0, recip_shift} - 6'd4;
          resume    <= S_PHASE;
          state     <= S_WAIT;
        end

        // The phase step leaves the mean phase of the fitted symbols in place, so the STS and data keep
        // the phase of the preamble CIR that the rake weights come from.
        S_PHASE: begin
          phase_step <= {offset - product[19:0], 12'd0};
          done       <= 1'b1;
          state      <= S_IDLE;
        end

        // the sums move onto the line of the new frequency, pivoting on the newest fitted z_k
        S_STEP_X: begin
          delta_y <= {2'b00, fit_sum_x} - mul_p[17:0];
          mul_a   <= {{(MUL_A_W - 8) {1'b0}}, newest_index};
          mul_b   <= {2'b00, fit_sum_x};
          resume  <= S_STEP_S;
          state   <= S_WAIT;
        end

        S_STEP_S: begin
          delta_xy <= {2'b00, fit_sum_xx} - mul_p[25:0];
          mul_a    <= {{(MUL_A_W - 18) {delta_y[17]}}, delta_y};
          mul_b    <= slope_b;
          resume   <= S_STEP_Y;
          state    <= S_WAIT;
        end

        S_STEP_Y: begin
          adjust_y  <= moved[SY_W-1:0];
          shift_sum <= shift_sum + moved[SY_W-1:0];
          mul_a     <= {{(MUL_A_W - 26) {delta_xy[25]}}, delta_xy};
          mul_b     <= slope_b;
          resume    <= S_STEP_XY;
          state     <= S_WAIT;
        end

        S_STEP_XY: begin
          adjust_xy    <= moved[SXY_W-1:0];
          mul_a        <= {{(MUL_A_W - 24) {freq_step[23]}}, freq_step};
          mul_b        <= {4'd0, step_samples};
          load_samples <= step_samples;
          resume       <= S_STEP_T;
          state        <= S_WAIT;
        end

        // The oscillator phase moves by the step times the samples since the window centre of the newest
        // fitted z_k, so the phase goes on from that z_k as if the step had been made there.
        S_STEP_T: begin
          phase_step <= mul_p[31:0];
          mul_a      <= {{(MUL_A_W - 15) {1'b0}}, reach_samples};
          mul_b      <= {1'b0, recip_mant};
          mul_shift  <= {1'b0, recip_shift} + {3'd0, spread_log2} - 6'd8;
          resume     <= S_STEP_Q;
          state      <= S_WAIT;
        end

        // reach of the load in 2^-8 symbol, and the mean step phase over the window across it
        S_STEP_Q: begin
          adjust_reach <= reach_now;
          adjust_large <= jump >= JUMP_LIMIT;
          mul_a        <= {{(MUL_A_W - 8) {1'b0}}, reach_now[7:0]};
          mul_b        <= {5'd0, reach_now[11:8], 9'd0} - 18'd256 + {10'd0, reach_now[7:0]};
          mul_shift    <= 6'd9;
          resume       <= S_STEP_G;
          state        <= S_WAIT;
        end

        S_STEP_G: begin
          mul_a     <= {{(MUL_A_W - 18) {1'b0}}, product[17:0]};
          mul_b     <= slope_b;
          mul_shift <= 6'd12;
          resume    <= S_STEP_M;
          state     <= S_WAIT;
        end

        S_STEP_M: begin
          adjust_move <= product[15:0];
          adjust_go   <= 1'b1;
          done        <= 1'b1;
          state       <= S_IDLE;
        end

        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

endmodule
