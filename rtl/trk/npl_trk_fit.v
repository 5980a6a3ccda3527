module npl_trk_fit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        restart,
    input  wire        add_go,
    input  wire        solve_go,
    input  wire        adjust_go,
    input  wire [33:0] adjust_y,
    input  wire [41:0] adjust_xy,
    input  wire [17:0] adjust_slope,
    input  wire [11:0] adjust_reach,
    input  wire [15:0] adjust_move,
    input  wire        adjust_large,
    input  wire [15:0] angle,
    input  wire [ 7:0] index,
    input  wire [67:0] mul_p,
    output reg  [49:0] mul_a,
    output reg  [17:0] mul_b,
    output wire        owns,
    output wire        done,
    output reg  [ 8:0] count,
    output reg  [15:0] sum_x,
    output reg  [23:0] sum_xx,
    output wire [49:0] slope
);

  localparam ANG_W = 16;
  localparam MUL_A_W = 50;
  localparam MUL_B_W = 18;
  localparam PROD_W = 68;
  localparam Y_W = 24;
  localparam SY_W = 34;
  localparam SXY_W = 42;
  localparam X_W = 8;
  localparam SX_W = 16;
  localparam SXX_W = 24;
  localparam NUM_W = 56;
  localparam DEN_W = 34;
  localparam QUO_W = 22;
  localparam REM_W = NUM_W + 5;
  localparam [8:0] COUNT_MAX = 9'd256;

  localparam [3:0] F_IDLE = 4'd0;
  localparam [3:0] F_WAIT = 4'd1;
  localparam [3:0] F_SUM = 4'd2;
  localparam [3:0] F_SQ = 4'd3;
  localparam [3:0] F_SXX = 4'd4;
  localparam [3:0] F_DEN = 4'd5;
  localparam [3:0] F_SXY = 4'd6;
  localparam [3:0] F_NUM = 4'd7;
  localparam [3:0] F_DIV = 4'd8;
  localparam [3:0] F_MOVE = 4'd9;
  localparam [3:0] F_ADD = 4'd10;

  reg [3:0] state;
  reg [3:0] resume;
  reg signed [Y_W-1:0] reference;
  reg signed [SY_W-1:0] sum_y;
  reg signed [SXY_W-1:0] sum_xy;
  reg [PROD_W-1:0] part;
  reg [DEN_W-1:0] den;
  reg [REM_W-1:0] rem;
  reg [QUO_W-1:0] quo;
  reg [4:0] step;
  reg negative;
  reg [ANG_W-1:0] work_angle;
  integer k;

  // the last two steps, each with its newest fitted z_k, slope, reach and the move of the z_k across its load
  reg               step_valid[0:1];
  reg [X_W-1:0]     step_x    [0:1];
  reg [17:0]        step_slope[0:1];
  reg [11:0]        step_reach[0:1];
  reg [ANG_W-1:0]   step_move [0:1];
  reg               step_large[0:1];
  reg [X_W-1:0]     distance  [0:1];
  reg               near      [0:1];

  // Each phase is unwrapped against a reference that moves halfway to it, so that a wrong wrap at low SNR
  // moves one phase and not every later one.
  wire signed [ANG_W-1:0] unwrap_step = $signed(work_angle - reference[ANG_W-1:0]);
  wire signed [Y_W-1:0] phase_next = (count == 9'd0) ? {{(Y_W - ANG_W) {work_angle[ANG_W-1]}}, work_angle}
                                                      : reference + {{(Y_W - ANG_W) {unwrap_step[ANG_W-1]}}, unwrap_step};
  wire signed [Y_W:0] reference_sum = {reference[Y_W-1], reference} + {phase_next[Y_W-1], phase_next};

  // slope N Sxy - Sx Sy over N Sxx - Sx^2, by long division of the magnitudes
  wire signed [PROD_W-1:0] num = $signed(part) - $signed(mul_p);
  wire [PROD_W-1:0] num_mag = num[PROD_W-1] ? -num : num;
  wire num_over = |num_mag[PROD_W-1:NUM_W-1];
  wire [REM_W-1:0] trial = {{(REM_W - DEN_W) {1'b0}}, den} << step;
  wire take = rem >= trial;
  wire [QUO_W-1:0] half = {1'b0, quo[QUO_W-1:1]} + {{(QUO_W - 1) {1'b0}}, quo[0]};
  wire signed [MUL_A_W-1:0] slope_mag = {{(MUL_A_W - QUO_W) {1'b0}}, half};

  // A z_k whose window lay wholly before a step's load is moved by s d, the one across the load by the move
  // that the solve formed for it, or dropped behind a large phase jump.
  wire before0 = near[0] && distance[0] < {4'd0, step_reach[0][11:8]};
  wire before1 = near[1] && distance[1] < {4'd0, step_reach[1][11:8]};
  wire across0 = near[0] && distance[0] == {4'd0, step_reach[0][11:8]} && step_reach[0][7:0] != 8'd0;
  wire across1 = near[1] && distance[1] == {4'd0, step_reach[1][11:8]} && step_reach[1][7:0] != 8'd0;
  wire drop = (across0 && step_large[0]) || (across1 && step_large[1]);
  wire signed [21:0] whole0 = $signed(step_slope[0]) * $signed({1'b0, distance[0][3:0]});
  wire signed [21:0] whole1 = $signed(step_slope[1]) * $signed({1'b0, distance[1][3:0]});
  wire [ANG_W-1:0] move0 = before0 ? whole0[19:4] : across0 ? step_move[0] : {ANG_W{1'b0}};
  wire [ANG_W-1:0] move1 = before1 ? whole1[19:4] : across1 ? step_move[1] : {ANG_W{1'b0}};

  wire add_now = add_go && state == F_IDLE;
  wire full = (count == COUNT_MAX);

  assign slope = negative ? -slope_mag : slope_mag;
  assign owns  = (state != F_IDLE);
  assign done  = (add_now && full) || (state == F_MOVE && drop) || state == F_SQ || (state == F_DIV && step == 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= F_IDLE;
      resume     <= F_IDLE;
      mul_a      <= {MUL_A_W{1'b0}};
      mul_b      <= {MUL_B_W{1'b0}};
      count      <= 9'd0;
      reference  <= {Y_W{1'b0}};
      sum_y      <= {SY_W{1'b0}};
      sum_xy     <= {SXY_W{1'b0}};
      sum_x      <= {SX_W{1'b0}};
      sum_xx     <= {SXX_W{1'b0}};
      part       <= {PROD_W{1'b0}};
      den        <= {DEN_W{1'b0}};
      rem        <= {REM_W{1'b0}};
      quo        <= {QUO_W{1'b0}};
      step       <= 5'd0;
      negative   <= 1'b0;
      work_angle <= {ANG_W{1'b0}};
      for (k = 0; k < 2; k = k + 1) begin
        step_valid[k] <= 1'b0;
        step_x[k]     <= {X_W{1'b0}};
        step_slope[k] <= 18'd0;
        step_reach[k] <= 12'd0;
        step_move[k]  <= {ANG_W{1'b0}};
        step_large[k] <= 1'b0;
        distance[k]   <= {X_W{1'b0}};
        near[k]       <= 1'b0;
      end
    end else if (clear) begin
      state         <= F_IDLE;
      count         <= 9'd0;
      step_valid[0] <= 1'b0;
      step_valid[1] <= 1'b0;
    end else if (restart) begin
      step_valid[0] <= 1'b0;
      step_valid[1] <= 1'b0;
      count  <= 9'd0;
      sum_y  <= {SY_W{1'b0}};
      sum_xy <= {SXY_W{1'b0}};
      sum_x  <= {SX_W{1'b0}};
      sum_xx <= {SXX_W{1'b0}};
    end else begin
      case (state)
        // the solve_go starts on the operands that the sequencer set, N Sxx
        F_IDLE: begin
          if (add_now && !full) begin
            work_angle  <= angle;
            distance[0] <= index - step_x[0];
            distance[1] <= index - step_x[1];
            near[0]     <= step_valid[0] && index > step_x[0];
            near[1]     <= step_valid[1] && index > step_x[1];
            state       <= F_MOVE;
          end else if (solve_go) begin
            state <= F_SXX;
          end else if (adjust_go) begin
            sum_y         <= sum_y - $signed(adjust_y);
            sum_xy        <= sum_xy - $signed(adjust_xy);
            step_valid[0] <= step_valid[1];
            step_x[0]     <= step_x[1];
            step_slope[0] <= step_slope[1];
            step_reach[0] <= step_reach[1];
            step_move[0]  <= step_move[1];
            step_large[0] <= step_large[1];
            step_valid[1] <= 1'b1;
            step_x[1]     <= index;
            step_slope[1] <= adjust_slope;
            step_reach[1] <= adjust_reach;
            step_move[1]  <= adjust_move;
            step_large[1] <= adjust_large;
          end
        end

        F_MOVE: begin
          work_angle <= work_angle - move0 - move1;
          state      <= drop ? F_IDLE : F_ADD;
        end

        F_ADD: begin
          reference <= (count == 9'd0) ? phase_next : reference_sum[Y_W:1];
          sum_y     <= sum_y + {{(SY_W - Y_W) {phase_next[Y_W-1]}}, phase_next};
          sum_x     <= sum_x + {{(SX_W - X_W) {1'b0}}, index};
          mul_a     <= {{(MUL_A_W - Y_W) {phase_next[Y_W-1]}}, phase_next};
          mul_b     <= {{(MUL_B_W - X_W) {1'b0}}, index};
          resume    <= F_SUM;
          state     <= F_WAIT;
        end

        F_WAIT: begin
          state <= resume;
        end

        F_SUM: begin
          sum_xy <= sum_xy + mul_p[SXY_W-1:0];
          mul_a  <= {{(MUL_A_W - X_W) {1'b0}}, index};
          mul_b  <= {{(MUL_B_W - X_W) {1'b0}}, index};
          resume <= F_SQ;
          state  <= F_WAIT;
        end

        F_SQ: begin
          sum_xx <= sum_xx + mul_p[SXX_W-1:0];
          count  <= count + 9'd1;
          state  <= F_IDLE;
        end

        F_SXX: begin
          part   <= mul_p;
          mul_a  <= {{(MUL_A_W - SX_W) {1'b0}}, sum_x};
          mul_b  <= {{(MUL_B_W - SX_W) {1'b0}}, sum_x};
          resume <= F_DEN;
          state  <= F_WAIT;
        end

        F_DEN: begin
          den    <= part[DEN_W-1:0] - mul_p[DEN_W-1:0];
          mul_a  <= {{(MUL_A_W - SXY_W) {sum_xy[SXY_W-1]}}, sum_xy};
          mul_b  <= {9'd0, count};
          resume <= F_SXY;
          state  <= F_WAIT;
        end

        F_SXY: begin
          part   <= mul_p;
          mul_a  <= {{(MUL_A_W - SY_W) {sum_y[SY_W-1]}}, sum_y};
          mul_b  <= {{(MUL_B_W - SX_W) {1'b0}}, sum_x};
          resume <= F_NUM;
          state  <= F_WAIT;
        end

        // the quotient is taken in 2^-21 turn and rounded
        F_NUM: begin
          negative <= num[PROD_W-1];
          rem      <= num_over ? {REM_W{1'b1}} : {num_mag[REM_W-6:0], 5'd0};
          quo      <= {QUO_W{1'b0}};
          step     <= QUO_W - 1;
          state    <= F_DIV;
        end

        F_DIV: begin
          quo <= {quo[QUO_W-2:0], take};
          if (take) begin
            rem <= rem - trial;
          end
          if (step == 5'd0) begin
            state <= F_IDLE;
          end else begin
            step <= step - 5'd1;
          end
        end

        default: begin
          state <= F_IDLE;
        end
      endcase
    end
  end

endmodule
