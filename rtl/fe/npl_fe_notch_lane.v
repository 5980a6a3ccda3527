module npl_fe_notch_lane #(
    parameter SAMPLE_W = 11,
    parameter AMP_W    = 15,
    parameter CORR_W   = 21
) (
    input  wire                clk,
    input  wire [         7:0] phase,
    input  wire [SAMPLE_W-1:0] in_i,
    input  wire [SAMPLE_W-1:0] in_q,
    input  wire [   AMP_W-1:0] amp_i,
    input  wire [   AMP_W-1:0] amp_q,
    output reg  [  SAMPLE_W:0] out_i,
    output reg  [  SAMPLE_W:0] out_q,
    output reg  [  CORR_W-1:0] corr_i,
    output reg  [  CORR_W-1:0] corr_q
);

  localparam TABLE_W = 8;
  localparam TONE_PROD_W = AMP_W + TABLE_W;
  localparam CORR_PROD_W = SAMPLE_W + 1 + TABLE_W;
  localparam TONE_SHIFT = 11;

  // tone phasor
  wire [TABLE_W-1:0] table_cos;
  wire [TABLE_W-1:0] table_sin;

  npl_fe_sincos u_sincos (
      .phase  (phase),
      .cos_out(table_cos),
      .sin_out(table_sin)
  );

  reg signed [ TABLE_W-1:0] cos_s1;
  reg signed [ TABLE_W-1:0] sin_s1;
  reg signed [ TABLE_W-1:0] cos_s2;
  reg signed [ TABLE_W-1:0] sin_s2;
  reg signed [ TABLE_W-1:0] cos_s3;
  reg signed [ TABLE_W-1:0] sin_s3;
  reg signed [ TABLE_W-1:0] cos_s4;
  reg signed [ TABLE_W-1:0] sin_s4;
  reg signed [SAMPLE_W-1:0] in_i_s1;
  reg signed [SAMPLE_W-1:0] in_q_s1;
  reg signed [SAMPLE_W-1:0] in_i_s2;
  reg signed [SAMPLE_W-1:0] in_q_s2;
  reg signed [SAMPLE_W-1:0] in_i_s3;
  reg signed [SAMPLE_W-1:0] in_q_s3;

  always @(posedge clk) begin
    cos_s1  <= table_cos;
    sin_s1  <= table_sin;
    cos_s2  <= cos_s1;
    sin_s2  <= sin_s1;
    cos_s3  <= cos_s2;
    sin_s3  <= sin_s2;
    cos_s4  <= cos_s3;
    sin_s4  <= sin_s3;
    in_i_s1 <= in_i;
    in_q_s1 <= in_q;
    in_i_s2 <= in_i_s1;
    in_q_s2 <= in_q_s1;
    in_i_s3 <= in_i_s2;
    in_q_s3 <= in_q_s2;
  end

  // tone estimate
  wire signed [AMP_W-1:0] amp_i_s = amp_i;
  wire signed [AMP_W-1:0] amp_q_s = amp_q;
  reg signed [TONE_PROD_W-1:0] prod_ic_s2;
  reg signed [TONE_PROD_W-1:0] prod_qs_s2;
  reg signed [TONE_PROD_W-1:0] prod_is_s2;
  reg signed [TONE_PROD_W-1:0] prod_qc_s2;
  reg signed [TONE_PROD_W:0] tone_i_s3;
  reg signed [TONE_PROD_W:0] tone_q_s3;

  always @(posedge clk) begin
    prod_ic_s2 <= amp_i_s * cos_s1;
    prod_qs_s2 <= amp_q_s * sin_s1;
    prod_is_s2 <= amp_i_s * sin_s1;
    prod_qc_s2 <= amp_q_s * cos_s1;
    tone_i_s3  <= prod_ic_s2 - prod_qs_s2;
    tone_q_s3  <= prod_is_s2 + prod_qc_s2;
  end

  // cancel
  wire signed [SAMPLE_W+1:0] tone_i = tone_i_s3[TONE_SHIFT+:SAMPLE_W+2];
  wire signed [SAMPLE_W+1:0] tone_q = tone_q_s3[TONE_SHIFT+:SAMPLE_W+2];
  wire signed [SAMPLE_W+1:0] diff_i = {{2{in_i_s3[SAMPLE_W-1]}}, in_i_s3} - tone_i;
  wire signed [SAMPLE_W+1:0] diff_q = {{2{in_q_s3[SAMPLE_W-1]}}, in_q_s3} - tone_q;
  wire diff_i_over = diff_i[SAMPLE_W+1] != diff_i[SAMPLE_W];
  wire diff_q_over = diff_q[SAMPLE_W+1] != diff_q[SAMPLE_W];

  always @(posedge clk) begin
    out_i <= diff_i_over ? {diff_i[SAMPLE_W+1], {SAMPLE_W{~diff_i[SAMPLE_W+1]}}} : diff_i[SAMPLE_W:0];
    out_q <= diff_q_over ? {diff_q[SAMPLE_W+1], {SAMPLE_W{~diff_q[SAMPLE_W+1]}}} : diff_q[SAMPLE_W:0];
  end

  // residual against the conjugate tone
  wire signed [SAMPLE_W:0] out_i_s = out_i;
  wire signed [SAMPLE_W:0] out_q_s = out_q;
  reg signed [CORR_PROD_W-1:0] prod_yc_i_s5;
  reg signed [CORR_PROD_W-1:0] prod_ys_q_s5;
  reg signed [CORR_PROD_W-1:0] prod_yc_q_s5;
  reg signed [CORR_PROD_W-1:0] prod_ys_i_s5;

  always @(posedge clk) begin
    prod_yc_i_s5 <= out_i_s * cos_s4;
    prod_ys_q_s5 <= out_q_s * sin_s4;
    prod_yc_q_s5 <= out_q_s * cos_s4;
    prod_ys_i_s5 <= out_i_s * sin_s4;
    corr_i <= prod_yc_i_s5 + prod_ys_q_s5;
    corr_q <= prod_yc_q_s5 - prod_ys_i_s5;
  end

endmodule
