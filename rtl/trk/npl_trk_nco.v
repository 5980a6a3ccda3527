module npl_trk_nco #(
    parameter LANES    = 8,
    parameter SAMPLE_W = 10,
    parameter FREQ_W   = 24,
    parameter PHASE_W  = 32
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      srst,
    input  wire                      in_vld,
    input  wire [LANES*SAMPLE_W-1:0] in_i,
    input  wire [LANES*SAMPLE_W-1:0] in_q,
    input  wire                      freq_load,
    input  wire [        FREQ_W-1:0] freq_value,
    input  wire                      phase_add,
    input  wire [       PHASE_W-1:0] phase_step,
    output reg  [        FREQ_W-1:0] freq,
    output reg                       out_vld,
    output reg  [LANES*SAMPLE_W-1:0] out_i,
    output reg  [LANES*SAMPLE_W-1:0] out_q
);

  localparam TABLE_PHASE_W = 10;
  localparam TABLE_W = 10;
  localparam PROD_W = SAMPLE_W + TABLE_W;
  localparam SUM_W = PROD_W + 1;
  localparam SHIFT = TABLE_W - 1;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (SHIFT - 1);
  localparam signed [SUM_W-1:0] LIMIT_POS = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] LIMIT_NEG = -((1 <<< (SAMPLE_W - 1)) - 1);

  integer lane;

  // phase accumulator, with the lane offsets following every frequency change
  reg [FREQ_W-1:0] freq_pending;
  reg freq_commit;
  reg [PHASE_W-1:0] phase_acc;
  reg [PHASE_W-1:0] lane_offset[0:LANES-1];
  wire [PHASE_W-1:0] freq_wide = {{(PHASE_W - FREQ_W) {freq[FREQ_W-1]}}, freq};
  wire [PHASE_W-1:0] pending_wide = {{(PHASE_W - FREQ_W) {freq_pending[FREQ_W-1]}}, freq_pending};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_pending <= {FREQ_W{1'b0}};
      freq_commit  <= 1'b0;
      freq         <= {FREQ_W{1'b0}};
      phase_acc    <= {PHASE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_offset[lane] <= {PHASE_W{1'b0}};
      end
    end else if (srst) begin
      freq_pending <= {FREQ_W{1'b0}};
      freq_commit  <= 1'b0;
      freq         <= {FREQ_W{1'b0}};
      phase_acc    <= {PHASE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_offset[lane] <= {PHASE_W{1'b0}};
      end
    end else begin
      freq_commit <= freq_load;
      if (freq_load) begin
        freq_pending <= freq_value;
      end
      if (freq_commit) begin
        freq <= freq_pending;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_offset[lane] <= pending_wide * lane;
        end
      end
      phase_acc <= phase_acc + (freq_wide << 3) + (phase_add ? phase_step : {PHASE_W{1'b0}});
    end
  end

  // lane phases and table
  reg  [LANES*TABLE_PHASE_W-1:0] phase_s1;
  reg  [     LANES*SAMPLE_W-1:0] in_i_s1;
  reg  [     LANES*SAMPLE_W-1:0] in_q_s1;
  reg  [     LANES*SAMPLE_W-1:0] in_i_s2;
  reg  [     LANES*SAMPLE_W-1:0] in_q_s2;
  reg  [      LANES*TABLE_W-1:0] cos_s2;
  reg  [      LANES*TABLE_W-1:0] sin_s2;
  wire [      LANES*TABLE_W-1:0] table_cos;
  wire [      LANES*TABLE_W-1:0] table_sin;
  reg  [                    2:0] vld_pipe;
  wire [LANES*TABLE_PHASE_W-1:0] lane_phase;

  genvar g;

  always @(posedge clk) begin
    phase_s1 <= lane_phase;
    in_i_s1  <= in_i;
    in_q_s1  <= in_q;
    in_i_s2  <= in_i_s1;
    in_q_s2  <= in_q_s1;
    cos_s2   <= table_cos;
    sin_s2   <= table_sin;
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_table
      wire [PHASE_W-1:0] phase_sum = phase_acc + lane_offset[g];

      assign lane_phase[g*TABLE_PHASE_W+:TABLE_PHASE_W] = phase_sum[PHASE_W-1-:TABLE_PHASE_W];

      npl_trk_sincos u_sincos (
          .phase  (phase_s1[g*TABLE_PHASE_W+:TABLE_PHASE_W]),
          .cos_out(table_cos[g*TABLE_W+:TABLE_W]),
          .sin_out(table_sin[g*TABLE_W+:TABLE_W])
      );
    end
  endgenerate

  // derotate: x times the conjugate phasor
  reg signed [PROD_W-1:0] prod_ic_s3[0:LANES-1];
  reg signed [PROD_W-1:0] prod_qs_s3[0:LANES-1];
  reg signed [PROD_W-1:0] prod_qc_s3[0:LANES-1];
  reg signed [PROD_W-1:0] prod_is_s3[0:LANES-1];

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      prod_ic_s3[lane] <= $signed(
          in_i_s2[lane*SAMPLE_W+:SAMPLE_W]
      ) * $signed(
          cos_s2[lane*TABLE_W+:TABLE_W]
      );
      prod_qs_s3[lane] <= $signed(
          in_q_s2[lane*SAMPLE_W+:SAMPLE_W]
      ) * $signed(
          sin_s2[lane*TABLE_W+:TABLE_W]
      );
      prod_qc_s3[lane] <= $signed(
          in_q_s2[lane*SAMPLE_W+:SAMPLE_W]
      ) * $signed(
          cos_s2[lane*TABLE_W+:TABLE_W]
      );
      prod_is_s3[lane] <= $signed(
          in_i_s2[lane*SAMPLE_W+:SAMPLE_W]
      ) * $signed(
          sin_s2[lane*TABLE_W+:TABLE_W]
      );
    end
  end

  // round and saturate
  function [SAMPLE_W-1:0] scale;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] rounded;
    reg signed [SUM_W-1:0] shifted;
    begin
      rounded = value + ROUND_HALF;
      shifted = rounded >>> SHIFT;
      if (shifted > LIMIT_POS) begin
        scale = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (shifted < LIMIT_NEG) begin
        scale = {1'b1, {(SAMPLE_W - 2) {1'b0}}, 1'b1};
      end else begin
        scale = shifted[SAMPLE_W-1:0];
      end
    end
  endfunction

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_sum
      wire signed [SUM_W-1:0] sum_i = $signed(
          {prod_ic_s3[g][PROD_W-1], prod_ic_s3[g]}
      ) + $signed(
          {prod_qs_s3[g][PROD_W-1], prod_qs_s3[g]}
      );
      wire signed [SUM_W-1:0] sum_q = $signed(
          {prod_qc_s3[g][PROD_W-1], prod_qc_s3[g]}
      ) - $signed(
          {prod_is_s3[g][PROD_W-1], prod_is_s3[g]}
      );

      always @(posedge clk) begin
        out_i[g*SAMPLE_W+:SAMPLE_W] <= scale(sum_i);
        out_q[g*SAMPLE_W+:SAMPLE_W] <= scale(sum_q);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_pipe <= 3'd0;
      out_vld  <= 1'b0;
    end else if (srst) begin
      vld_pipe <= 3'd0;
      out_vld  <= 1'b0;
    end else begin
      vld_pipe <= {vld_pipe[1:0], in_vld};
      out_vld  <= vld_pipe[2];
    end
  end

endmodule
