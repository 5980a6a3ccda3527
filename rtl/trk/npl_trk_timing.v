module npl_trk_timing (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        restart,
    input  wire        zk_take,
    input  wire [21:0] zk_diff_i,
    input  wire [21:0] zk_diff_q,
    input  wire [21:0] zk_noise_i,
    input  wire [21:0] zk_noise_q,
    input  wire [ 9:0] zk_mid,
    input  wire [23:0] z_re,
    input  wire [23:0] z_im,
    input  wire        measure,
    input  wire [ 2:0] length,
    input  wire        defer,
    input  wire        locking,
    input  wire [46:0] mul_p,
    output reg  [35:0] mul_a,
    output reg  [17:0] mul_b,
    output wire        running,
    output wire        busy,
    output wire        block_end,
    output reg         block_done,
    output reg         adjust_vld,
    output reg  [41:0] adjust,
    output reg  [ 7:0] timing_last,
    output reg  [ 3:0] timing_count
);

  localparam OFF_W = 16;
  localparam S_W = 36;
  localparam D_W = 12;
  localparam W_W = 46;
  localparam NUM_W = 47;
  localparam REM_W = 48;
  // G = 35/64 sample in 2^-8 sample, and the largest correction, one sample
  localparam signed [17:0] GAIN = 18'sd140;
  localparam [9:0] LIMIT = 10'd256;

  localparam [3:0] T_IDLE = 4'd0;
  localparam [3:0] T_START = 4'd1;
  localparam [3:0] T_P1 = 4'd2;
  localparam [3:0] T_P2 = 4'd3;
  localparam [3:0] T_E1 = 4'd4;
  localparam [3:0] T_E2 = 4'd5;
  localparam [3:0] T_N1 = 4'd6;
  localparam [3:0] T_N2 = 4'd7;
  localparam [3:0] T_N3 = 4'd8;
  localparam [3:0] T_W1 = 4'd9;
  localparam [3:0] T_W2 = 4'd10;
  localparam [3:0] T_W3 = 4'd11;
  localparam [3:0] T_BLOCK = 4'd12;

  reg [3:0] state;
  reg [2:0] count;
  reg first;
  reg [3:0] shift;
  reg signed [21:0] work_di;
  reg signed [21:0] work_dq;
  reg signed [21:0] work_ni;
  reg signed [21:0] work_nq;
  reg signed [9:0] work_mid;
  reg signed [OFF_W-1:0] zi;
  reg signed [OFF_W-1:0] zq;
  reg signed [OFF_W-1:0] di;
  reg signed [OFF_W-1:0] dq;
  reg signed [OFF_W-1:0] ni;
  reg signed [OFF_W-1:0] nq;
  reg signed [S_W-1:0] sum_p;
  reg signed [S_W-1:0] sum_e;
  reg [S_W-1:0] sum_z;
  reg signed [W_W-1:0] sum_w;
  reg [31:0] energy;
  reg signed [32:0] weight;
  // The weight is extended from its own sign. A window whose noise outweighs its peak window
  // turns the weight negative only at the last subtraction.
  wire signed [32:0] weight_last = weight - {1'b0, mul_p[31:0]};

  // divider, which runs beside the sequencer
  reg div_run;
  reg div_done;
  reg held;
  reg div_neg;
  reg [1:0] div_gain;
  reg [REM_W-1:0] rem;
  reg [S_W-1:0] den;
  reg [9:0] quo;
  reg [3:0] step;

  function [4:0] leading_one;
    input [21:0] value;
    integer b;
    begin
      leading_one = 5'd0;
      for (b = 0; b < 22; b = b + 1) begin
        if (value[b]) leading_one = b[4:0];
      end
    end
  endfunction

  function signed [OFF_W-1:0] scaled;
    input signed [23:0] value;
    input [3:0] amount;
    reg signed [23:0] moved;
    begin
      moved = value >>> amount;
      if (moved > 24'sd32767) scaled = 16'sd32767;
      else if (moved < -24'sd32768) scaled = -16'sd32768;
      else scaled = moved[OFF_W-1:0];
    end
  endfunction

  wire [21:0] mag_i = z_re[23] ? -z_re[21:0] : z_re[21:0];
  wire [21:0] mag_q = z_im[23] ? -z_im[21:0] : z_im[21:0];
  wire [4:0] lead = leading_one(mag_i | mag_q);
  wire [3:0] shift_first = (lead > 5'd10) ? lead[3:0] - 4'd10 : 4'd0;
  wire [3:0] shift_use = (count == 3'd0) ? shift_first : shift;
  wire signed [NUM_W-1:0] num = $signed(mul_p[NUM_W-1:0]) + {sum_w[W_W-1], sum_w};
  wire [REM_W-1:0] num_mag = num[NUM_W-1] ? -{{(REM_W - NUM_W) {num[NUM_W-1]}}, num} : {{(REM_W - NUM_W) {1'b0}}, num};
  wire [REM_W-1:0] den_wide = {{(REM_W - S_W) {1'b0}}, sum_e[S_W-1:0]};
  wire block_weak = sum_e[S_W-1] || (sum_e[S_W-1:0] <= {3'd0, sum_z[S_W-1:3]});
  // signal at least 6 dB over the window noise: 5 Se >= 4 Sz
  wire block_strong = ({sum_e, 2'b00} + {2'b00, sum_e}) >= {sum_z, 2'b00};
  wire over = num_mag >= (den_wide << 10);
  wire [REM_W-1:0] trial = {{(REM_W - S_W) {1'b0}}, den} << step;
  wire take = rem >= trial;

  // c = -g ((G Sp + Sw) / Se - x_t) in 2^-8 sample, g of 1, 1/2 or 1/4, clipped to one sample. The target
  // x_t holds the pulse a quarter sample from the window centre toward the peak tap, so that the preamble
  // first path lies near a tap and not between two, where the STS bank taken at another point of the
  // drift can hold it on the other tap.
  localparam signed [D_W+1:0] TARGET = -14'sd64;
  wire signed [D_W+1:0] c_full = (div_neg ? $signed({4'd0, quo}) : -$signed({4'd0, quo})) + TARGET;
  wire signed [D_W+1:0] c_gain = c_full >>> div_gain;
  wire signed [D_W+1:0] limit_wide = {{(D_W - 8) {1'b0}}, LIMIT};
  wire signed [9:0] c = (c_gain > limit_wide) ? $signed(LIMIT) : (c_gain < -limit_wide) ? -$signed(LIMIT) : c_gain[9:0];

  assign block_end = (state == T_BLOCK);
  assign busy = div_run || div_done;
  assign running = (state != T_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= T_IDLE;
      mul_a        <= 36'd0;
      mul_b        <= 18'd0;
      count        <= 3'd0;
      first        <= 1'b0;
      shift        <= 4'd0;
      work_di      <= 22'd0;
      work_dq      <= 22'd0;
      work_ni      <= 22'd0;
      work_nq      <= 22'd0;
      work_mid     <= 10'd0;
      zi           <= {OFF_W{1'b0}};
      zq           <= {OFF_W{1'b0}};
      di           <= {OFF_W{1'b0}};
      dq           <= {OFF_W{1'b0}};
      ni           <= {OFF_W{1'b0}};
      nq           <= {OFF_W{1'b0}};
      sum_p        <= {S_W{1'b0}};
      sum_e        <= {S_W{1'b0}};
      sum_z        <= {S_W{1'b0}};
      sum_w        <= {W_W{1'b0}};
      energy       <= 32'd0;
      weight       <= 33'd0;
      div_run      <= 1'b0;
      div_done     <= 1'b0;
      div_neg      <= 1'b0;
      div_gain     <= 2'd0;
      rem          <= {REM_W{1'b0}};
      den          <= {S_W{1'b0}};
      quo          <= 10'd0;
      step         <= 4'd0;
      held         <= 1'b0;
      block_done   <= 1'b0;
      adjust_vld   <= 1'b0;
      adjust       <= 42'd0;
      timing_last  <= 8'd0;
      timing_count <= 4'd0;
    end else if (clear) begin
      state      <= T_IDLE;
      count      <= 3'd0;
      sum_p      <= {S_W{1'b0}};
      sum_e      <= {S_W{1'b0}};
      sum_z      <= {S_W{1'b0}};
      sum_w      <= {W_W{1'b0}};
      div_run    <= 1'b0;
      div_done   <= 1'b0;
      held       <= 1'b0;
      block_done <= 1'b0;
      adjust_vld <= 1'b0;
    end else begin
      adjust_vld <= 1'b0;

      if (zk_take) begin
        work_di  <= zk_diff_i;
        work_dq  <= zk_diff_q;
        work_mid <= zk_mid;
        work_ni  <= zk_noise_i;
        work_nq  <= zk_noise_q;
      end

      // correction, one quotient bit a cycle
      if (div_run) begin
        if (take) begin
          rem <= rem - trial;
          quo <= quo | (10'd1 << step);
        end
        if (step == 4'd0) begin
          div_run <= 1'b0;
        end else begin
          step <= step - 4'd1;
        end
      end
      div_done <= div_run && step == 4'd0;
      // the correction of a one-block lock phase waits for the lock
      if (div_done) begin
        adjust_vld   <= !defer;
        held         <= defer;
        adjust       <= {c[9:0], 32'd0};
        timing_last  <= c[9:2];
        timing_count <= (timing_count == 4'hF) ? timing_count : timing_count + 4'd1;
      end
      if (locking && held) begin
        adjust_vld <= 1'b1;
        held       <= 1'b0;
      end

      // seven products a z_k, one a cycle, each taken two cycles after it is set, then the numerator of the block
      case (state)
        T_IDLE: begin
          if (measure) begin
            state <= T_START;
          end
        end

        T_START: begin
          shift <= shift_use;
          zi    <= scaled(z_re, shift_use);
          zq    <= scaled(z_im, shift_use);
          di    <= scaled({{2{work_di[21]}}, work_di}, shift_use);
          dq    <= scaled({{2{work_dq[21]}}, work_dq}, shift_use);
          ni    <= scaled({{2{work_ni[21]}}, work_ni}, shift_use);
          nq    <= scaled({{2{work_nq[21]}}, work_nq}, shift_use);
          state <= T_P1;
        end

        T_P1: begin
          mul_a <= {{(S_W - OFF_W) {zi[OFF_W-1]}}, zi};
          mul_b <= {{(18 - OFF_W) {di[OFF_W-1]}}, di};
          state <= T_P2;
        end

        T_P2: begin
          mul_a <= {{(S_W - OFF_W) {zq[OFF_W-1]}}, zq};
          mul_b <= {{(18 - OFF_W) {dq[OFF_W-1]}}, dq};
          state <= T_E1;
        end

        T_E1: begin
          sum_p <= sum_p + {{(S_W - 32) {mul_p[31]}}, mul_p[31:0]};
          mul_a <= {{(S_W - OFF_W) {zi[OFF_W-1]}}, zi};
          mul_b <= {{(18 - OFF_W) {zi[OFF_W-1]}}, zi};
          state <= T_E2;
        end

        T_E2: begin
          sum_p <= sum_p + {{(S_W - 32) {mul_p[31]}}, mul_p[31:0]};
          mul_a <= {{(S_W - OFF_W) {zq[OFF_W-1]}}, zq};
          mul_b <= {{(18 - OFF_W) {zq[OFF_W-1]}}, zq};
          state <= T_N1;
        end

        T_N1: begin
          energy <= mul_p[31:0];
          mul_a  <= {{(S_W - OFF_W) {ni[OFF_W-1]}}, ni};
          mul_b  <= {{(18 - OFF_W) {ni[OFF_W-1]}}, ni};
          state  <= T_N2;
        end

        T_N2: begin
          sum_z  <= sum_z + {{(S_W - 32) {1'b0}}, energy + mul_p[31:0]};
          sum_e  <= sum_e + {{(S_W - 32) {1'b0}}, energy + mul_p[31:0]};
          weight <= {1'b0, energy + mul_p[31:0]};
          mul_a  <= {{(S_W - OFF_W) {nq[OFF_W-1]}}, nq};
          mul_b  <= {{(18 - OFF_W) {nq[OFF_W-1]}}, nq};
          state  <= T_N3;
        end

        T_N3: begin
          sum_e  <= sum_e - {{(S_W - 32) {1'b0}}, mul_p[31:0]};
          weight <= weight - {1'b0, mul_p[31:0]};
          state  <= T_W1;
        end

        T_W1: begin
          sum_e  <= sum_e - {{(S_W - 32) {1'b0}}, mul_p[31:0]};
          weight <= weight_last;
          mul_a  <= {{(S_W - 33) {weight_last[32]}}, weight_last};
          mul_b  <= {{(18 - 10) {work_mid[9]}}, work_mid};
          state  <= T_W2;
        end

        T_W2: begin
          mul_a <= sum_p;
          mul_b <= GAIN;
          state <= T_W3;
        end

        T_W3: begin
          sum_w <= sum_w + $signed(mul_p[W_W-1:0]);
          if (count + 3'd1 == length) begin
            state <= T_BLOCK;
          end else begin
            count <= count + 3'd1;
            state <= T_IDLE;
          end
        end

        // a weak block makes no correction
        T_BLOCK: begin
          block_done <= 1'b1;
          count      <= 3'd0;
          sum_p <= {S_W{1'b0}};
          sum_e <= {S_W{1'b0}};
          sum_z <= {S_W{1'b0}};
          sum_w <= {W_W{1'b0}};
          if (!block_weak) begin
            div_run  <= 1'b1;
            div_neg  <= num[NUM_W-1];
            div_gain <= !first ? 2'd2 : block_strong ? 2'd0 : 2'd1;
            first    <= 1'b0;
            rem      <= over ? {REM_W{1'b0}} : num_mag;
            den      <= sum_e;
            quo      <= over ? 10'h3FF : 10'd0;
            step     <= 4'd9;
          end
          state <= T_IDLE;
        end

        default: begin
          state <= T_IDLE;
        end
      endcase

      if (restart) begin
        count        <= 3'd0;
        first        <= 1'b1;
        sum_p        <= {S_W{1'b0}};
        sum_e        <= {S_W{1'b0}};
        sum_z        <= {S_W{1'b0}};
        sum_w        <= {W_W{1'b0}};
        div_run      <= 1'b0;
        div_done     <= 1'b0;
        held         <= 1'b0;
        block_done   <= 1'b0;
        timing_count <= 4'd0;
      end
    end
  end

endmodule
