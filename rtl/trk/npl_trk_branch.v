module npl_trk_branch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        capture,
    input  wire        acq_det_strong,
    input  wire [ 4:0] acq_det_bin,
    input  wire [23:0] acq_det_diff_i,
    input  wire [23:0] acq_det_diff_q,
    input  wire [71:0] acq_det_qsum_i,
    input  wire [71:0] acq_det_qsum_q,
    input  wire        half_segment,
    input  wire        diff_only,
    input  wire        quarter_clear,
    input  wire        quarter_take,
    input  wire [15:0] angle,
    output reg         det_strong,
    output reg  [23:0] det_diff_i,
    output reg  [23:0] det_diff_q,
    output wire [17:0] first_qsum_i,
    output wire [17:0] first_qsum_q,
    output reg  [17:0] next_qsum_i,
    output reg  [17:0] next_qsum_q,
    output reg  [ 1:0] quarter,
    output wire [21:0] segment_angle
);

  localparam ANG_W = 16;
  localparam QSUM_W = 18;

  integer k;

  reg [4:0] det_bin;
  reg [71:0] det_qsum_i;
  reg [71:0] det_qsum_q;
  reg [ANG_W-1:0] quarter_angle[0:3];

  assign first_qsum_i = det_qsum_i[QSUM_W-1:0];
  assign first_qsum_q = det_qsum_q[QSUM_W-1:0];

  always @(*) begin
    case (quarter)
      2'd0: begin
        next_qsum_i = det_qsum_i[1*QSUM_W+:QSUM_W];
        next_qsum_q = det_qsum_q[1*QSUM_W+:QSUM_W];
      end
      2'd1: begin
        next_qsum_i = det_qsum_i[2*QSUM_W+:QSUM_W];
        next_qsum_q = det_qsum_q[2*QSUM_W+:QSUM_W];
      end
      default: begin
        next_qsum_i = det_qsum_i[3*QSUM_W+:QSUM_W];
        next_qsum_q = det_qsum_q[3*QSUM_W+:QSUM_W];
      end
    endcase
  end

  // branch choice: quarter sums, then the search bin, then the adjacent-period angle
  wire signed [ANG_W-1:0] quarter_step_1 = $signed(quarter_angle[1] - quarter_angle[0]);
  wire signed [ANG_W-1:0] quarter_step_2 = $signed(quarter_angle[2] - quarter_angle[1]);
  wire signed [ANG_W-1:0] quarter_step_3 = $signed(quarter_angle[3] - quarter_angle[2]);
  wire signed [ANG_W+2:0] quarter_total = {{3{quarter_step_1[ANG_W-1]}}, quarter_step_1[ANG_W-1:0]}
                                        + {{3{quarter_step_2[ANG_W-1]}}, quarter_step_2[ANG_W-1:0]}
                                        + {{3{quarter_step_3[ANG_W-1]}}, quarter_step_3[ANG_W-1:0]};
  wire signed [ANG_W+2:0] quarter_third = (quarter_total >>> 2) + (quarter_total >>> 4) + (quarter_total >>> 6)
                                        + (quarter_total >>> 8) + (quarter_total >>> 10);
  wire signed [ANG_W+5:0] segment_quarter = half_segment ? {{2{quarter_third[ANG_W+2]}}, quarter_third, 1'b0}
                                                         : {{1{quarter_third[ANG_W+2]}}, quarter_third, 2'b00};
  wire signed [ANG_W+5:0] bin_angle = {{6{1'b0}}, det_bin, 11'd0};
  wire signed [ANG_W+5:0] bin_turns = (segment_quarter - bin_angle + 22'sd32768) >>> ANG_W;
  wire signed [ANG_W+5:0] segment_bin = bin_angle + (bin_turns <<< ANG_W);
  wire signed [ANG_W+5:0] diff_angle = {{6{angle[ANG_W-1]}}, angle};
  wire signed [ANG_W+5:0] diff_turns = (segment_bin - diff_angle + 22'sd32768) >>> ANG_W;

  // At P = 124 and 248 one segment turn exceeds twice the range, so the angle of D is the branch.
  assign segment_angle = diff_only ? diff_angle : diff_angle + (diff_turns <<< ANG_W);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_bin    <= 5'd0;
      det_strong <= 1'b0;
      det_diff_i <= 24'd0;
      det_diff_q <= 24'd0;
      det_qsum_i <= 72'd0;
      det_qsum_q <= 72'd0;
      quarter    <= 2'd0;
      for (k = 0; k < 4; k = k + 1) begin
        quarter_angle[k] <= {ANG_W{1'b0}};
      end
    end else begin
      if (capture) begin
        det_bin    <= acq_det_bin;
        det_strong <= acq_det_strong;
        det_diff_i <= acq_det_diff_i;
        det_diff_q <= acq_det_diff_q;
        det_qsum_i <= acq_det_qsum_i;
        det_qsum_q <= acq_det_qsum_q;
      end
      if (quarter_clear) begin
        quarter <= 2'd0;
      end else if (quarter_take) begin
        quarter_angle[quarter] <= angle;
        if (quarter != 2'd3) begin
          quarter <= quarter + 2'd1;
        end
      end
    end
  end

endmodule
