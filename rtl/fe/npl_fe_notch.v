module npl_fe_notch #(
    parameter LANES    = 8,
    parameter SAMPLE_W = 11
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          srst,
    input  wire                          enable,
    input  wire                          update,
    input  wire [                   3:0] block_log2,
    input  wire [                   3:0] mu_shift,
    input  wire [                   4:0] freq_shift,
    input  wire [                   5:0] lock_min,
    input  wire [                  19:0] freq_init,
    input  wire [    LANES*SAMPLE_W-1:0] in_i,
    input  wire [    LANES*SAMPLE_W-1:0] in_q,
    output wire [LANES*(SAMPLE_W+1)-1:0] out_i,
    output wire [LANES*(SAMPLE_W+1)-1:0] out_q,
    output reg  [                  19:0] freq,
    output wire [                   7:0] amp_mag
);

  localparam PHASE_W = 20;
  localparam AMP_W = 15;
  localparam AMP_FRAC = 4;
  localparam ACC_W = AMP_W + AMP_FRAC + 2;
  localparam CORR_W = 21;
  localparam LANE_SUM_W = CORR_W + 3;
  localparam BLOCK_W = LANE_SUM_W + 15;
  localparam TURN_W = 2 * ACC_W + 1;
  localparam ERROR_W = 16;
  localparam CORR_LATENCY = 7;

  integer               lane;

  // oscillator
  reg     [PHASE_W-1:0] phase_base;
  reg     [PHASE_W-1:0] lane_offset  [0:LANES-1];
  reg     [PHASE_W-1:0] freq_pending;
  reg                   freq_load;

  // the start frequency is taken when the canceller is switched on, and kept while the receiver is off
  reg                   enable_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_d <= 1'b0;
    end else begin
      enable_d <= enable && !srst;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_base <= {PHASE_W{1'b0}};
      freq       <= {PHASE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_offset[lane] <= {PHASE_W{1'b0}};
      end
    end else if (srst || !enable || !enable_d) begin
      phase_base <= {PHASE_W{1'b0}};
      freq       <= freq_init;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_offset[lane] <= freq_init * lane[2:0];
      end
    end else begin
      phase_base <= phase_base + (freq << 3);
      if (freq_load) begin
        freq <= freq_pending;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_offset[lane] <= freq_pending * lane[2:0];
        end
      end
    end
  end

  // lanes
  reg [AMP_W-1:0] amp_i_round;
  reg [AMP_W-1:0] amp_q_round;
  wire [LANES*CORR_W-1:0] corr_i;
  wire [LANES*CORR_W-1:0] corr_q;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire [PHASE_W-1:0] lane_phase = phase_base + lane_offset[g];

      npl_fe_notch_lane #(
          .SAMPLE_W(SAMPLE_W),
          .AMP_W   (AMP_W),
          .CORR_W  (CORR_W)
      ) u_lane (
          .clk   (clk),
          .phase (lane_phase[PHASE_W-1-:8]),
          .in_i  (in_i[g*SAMPLE_W+:SAMPLE_W]),
          .in_q  (in_q[g*SAMPLE_W+:SAMPLE_W]),
          .amp_i (amp_i_round),
          .amp_q (amp_q_round),
          .out_i (out_i[g*(SAMPLE_W+1)+:SAMPLE_W+1]),
          .out_q (out_q[g*(SAMPLE_W+1)+:SAMPLE_W+1]),
          .corr_i(corr_i[g*CORR_W+:CORR_W]),
          .corr_q(corr_q[g*CORR_W+:CORR_W])
      );
    end
  endgenerate

  // lane sum
  function signed [LANE_SUM_W-1:0] widen;
    input [CORR_W-1:0] value;
    begin
      widen = {{(LANE_SUM_W - CORR_W) {value[CORR_W-1]}}, value};
    end
  endfunction

  reg signed [LANE_SUM_W-1:0] pair_i_s1[0:3];
  reg signed [LANE_SUM_W-1:0] pair_q_s1[0:3];
  reg signed [LANE_SUM_W-1:0] sum_i_s2;
  reg signed [LANE_SUM_W-1:0] sum_q_s2;

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      pair_i_s1[lane] <= widen(
          corr_i[2*lane*CORR_W+:CORR_W]
      ) + widen(
          corr_i[(2*lane+1)*CORR_W+:CORR_W]
      );
      pair_q_s1[lane] <= widen(
          corr_q[2*lane*CORR_W+:CORR_W]
      ) + widen(
          corr_q[(2*lane+1)*CORR_W+:CORR_W]
      );
    end
    sum_i_s2 <= pair_i_s1[0] + pair_i_s1[1] + pair_i_s1[2] + pair_i_s1[3];
    sum_q_s2 <= pair_q_s1[0] + pair_q_s1[1] + pair_q_s1[2] + pair_q_s1[3];
  end

  // block accumulation, restarted after each update so that every sum sees one amplitude
  reg [14:0] block_cycle;
  reg [4:0] settle;
  reg signed [BLOCK_W-1:0] block_i;
  reg signed [BLOCK_W-1:0] block_q;
  reg block_done;
  wire [14:0] block_last = (15'd1 << block_log2) - 15'd1;
  wire signed [BLOCK_W-1:0] block_i_next = block_i + {{(BLOCK_W - LANE_SUM_W) {sum_i_s2[LANE_SUM_W-1]}}, sum_i_s2};
  wire signed [BLOCK_W-1:0] block_q_next = block_q + {{(BLOCK_W - LANE_SUM_W) {sum_q_s2[LANE_SUM_W-1]}}, sum_q_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cycle <= 15'd0;
      settle      <= 5'd0;
      block_i     <= {BLOCK_W{1'b0}};
      block_q     <= {BLOCK_W{1'b0}};
      block_done  <= 1'b0;
    end else if (srst || !enable || !update) begin
      block_cycle <= 15'd0;
      settle      <= CORR_LATENCY + 2;
      block_i     <= {BLOCK_W{1'b0}};
      block_q     <= {BLOCK_W{1'b0}};
      block_done  <= 1'b0;
    end else begin
      block_done <= 1'b0;
      if (settle != 5'd0) begin
        settle  <= settle - 5'd1;
        block_i <= {BLOCK_W{1'b0}};
        block_q <= {BLOCK_W{1'b0}};
      end else if (block_cycle == block_last) begin
        block_cycle <= 15'd0;
        block_i     <= block_i_next;
        block_q     <= block_q_next;
        block_done  <= 1'b1;
        settle      <= CORR_LATENCY + 8;
      end else begin
        block_cycle <= block_cycle + 15'd1;
        block_i     <= block_i_next;
        block_q     <= block_q_next;
      end
    end
  end

  // amplitude by lms
  reg signed [ACC_W-1:0] amp_i;
  reg signed [ACC_W-1:0] amp_q;
  reg signed [ACC_W-1:0] amp_i_prev;
  reg signed [ACC_W-1:0] amp_q_prev;
  reg signed [BLOCK_W-1:0] step_i;
  reg signed [BLOCK_W-1:0] step_q;
  reg [4:0] update_pipe;
  wire [5:0] step_shift = {2'b00, block_log2} + {2'b00, mu_shift};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pipe <= 5'd0;
      step_i      <= {BLOCK_W{1'b0}};
      step_q      <= {BLOCK_W{1'b0}};
      amp_i       <= {ACC_W{1'b0}};
      amp_q       <= {ACC_W{1'b0}};
      amp_i_prev  <= {ACC_W{1'b0}};
      amp_q_prev  <= {ACC_W{1'b0}};
      amp_i_round <= {AMP_W{1'b0}};
      amp_q_round <= {AMP_W{1'b0}};
    end else if (srst || !enable) begin
      update_pipe <= 5'd0;
      step_i      <= {BLOCK_W{1'b0}};
      step_q      <= {BLOCK_W{1'b0}};
      amp_i       <= {ACC_W{1'b0}};
      amp_q       <= {ACC_W{1'b0}};
      amp_i_prev  <= {ACC_W{1'b0}};
      amp_q_prev  <= {ACC_W{1'b0}};
      amp_i_round <= {AMP_W{1'b0}};
      amp_q_round <= {AMP_W{1'b0}};
    end else begin
      update_pipe <= {update_pipe[3:0], block_done};
      if (block_done) begin
        step_i <= block_i >>> step_shift;
        step_q <= block_q >>> step_shift;
      end
      if (update_pipe[0]) begin
        amp_i_prev <= amp_i;
        amp_q_prev <= amp_q;
        amp_i      <= amp_i + step_i[ACC_W-1:0];
        amp_q      <= amp_q + step_q[ACC_W-1:0];
      end
      if (update_pipe[1]) begin
        amp_i_round <= amp_i[ACC_W-1-:AMP_W] + {{(AMP_W - 1) {1'b0}}, amp_i[ACC_W-AMP_W-1]};
        amp_q_round <= amp_q[ACC_W-1-:AMP_W] + {{(AMP_W - 1) {1'b0}}, amp_q[ACC_W-AMP_W-1]};
      end
    end
  end

  // frequency from the turn of the amplitude between blocks
  reg signed [2*ACC_W-1:0] prod_rr;
  reg signed [2*ACC_W-1:0] prod_ii;
  reg signed [2*ACC_W-1:0] prod_ir;
  reg signed [2*ACC_W-1:0] prod_ri;
  reg signed [ TURN_W-1:0] align;
  reg signed [ TURN_W-1:0] turn;
  reg signed [ERROR_W-1:0] error;
  reg                      error_ok;
  reg        [ TURN_W-1:0] magnitude;
  reg        [        5:0] msb;
  integer                  bit_index;

  always @(*) begin
    magnitude = (align[TURN_W-1] ? -align : align) | (turn[TURN_W-1] ? -turn : turn);
    msb = 6'd0;
    for (bit_index = 0; bit_index < TURN_W; bit_index = bit_index + 1) begin
      if (magnitude[bit_index]) begin
        msb = bit_index[5:0];
      end
    end
  end

  wire signed [TURN_W-1:0] turn_norm = (msb > ERROR_W - 2) ? (turn >>> (msb - (ERROR_W - 2))) : (turn <<< ((ERROR_W - 2) - msb));
  wire signed [ERROR_W+1:0] error_half = (freq_shift == 5'd0) ? {(ERROR_W + 2) {1'b0}} : ({{(ERROR_W + 1) {1'b0}}, 1'b1} <<< (freq_shift - 5'd1));
  wire signed [ERROR_W+1:0] error_round = {{2{error[ERROR_W-1]}}, error} + error_half;
  wire signed [ERROR_W+1:0] error_scaled = error_round >>> freq_shift;
  wire signed [PHASE_W-1:0] freq_step = {
    {(PHASE_W - ERROR_W - 2) {error_scaled[ERROR_W+1]}}, error_scaled
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_rr      <= {2 * ACC_W{1'b0}};
      prod_ii      <= {2 * ACC_W{1'b0}};
      prod_ir      <= {2 * ACC_W{1'b0}};
      prod_ri      <= {2 * ACC_W{1'b0}};
      align        <= {TURN_W{1'b0}};
      turn         <= {TURN_W{1'b0}};
      error        <= {ERROR_W{1'b0}};
      error_ok     <= 1'b0;
      freq_pending <= {PHASE_W{1'b0}};
      freq_load    <= 1'b0;
    end else if (srst || !enable) begin
      error_ok     <= 1'b0;
      freq_load    <= 1'b0;
      freq_pending <= freq_init;
    end else begin
      freq_load <= 1'b0;
      if (update_pipe[1]) begin
        prod_rr <= amp_i * amp_i_prev;
        prod_ii <= amp_q * amp_q_prev;
        prod_ir <= amp_q * amp_i_prev;
        prod_ri <= amp_i * amp_q_prev;
      end
      if (update_pipe[2]) begin
        align <= prod_rr + prod_ii;
        turn  <= prod_ir - prod_ri;
      end
      if (update_pipe[3]) begin
        error    <= turn_norm[ERROR_W-1:0];
        error_ok <= msb >= lock_min;
      end
      if (update_pipe[4] && error_ok) begin
        freq_pending <= freq + freq_step;
        freq_load    <= 1'b1;
      end
    end
  end

  assign amp_mag = {2'b00, msb};

endmodule
