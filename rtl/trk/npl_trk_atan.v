module npl_trk_atan #(
    parameter IN_W  = 24,
    parameter ANG_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             srst,
    input  wire             start,
    input  wire [ IN_W-1:0] in_re,
    input  wire [ IN_W-1:0] in_im,
    output reg              done,
    output reg  [ANG_W-1:0] angle
);

  localparam VEC_W = IN_W + 2;
  localparam TAN_W = 18;
  localparam TAN_FRAC = 17;
  localparam PROD_W = VEC_W + TAN_W;
  localparam STEPS = 13;
  localparam [0:0] ST_IDLE = 1'd0;
  localparam [0:0] ST_STEP = 1'd1;
  localparam [ANG_W-1:0] QUARTER = {2'b01, {(ANG_W - 2) {1'b0}}};
  localparam [ANG_W-1:0] HALF = {1'b1, {(ANG_W - 1) {1'b0}}};

  reg         [       0:0] state;
  reg         [       3:0] step;
  reg         [ VEC_W-1:0] vec_x;
  reg         [ VEC_W-1:0] vec_y;
  reg         [ ANG_W-1:0] octant_angle;
  reg                      flip_half;
  reg                      flip_sign;
  reg                      flip_octant;

  // fold into the first octant
  wire signed [    IN_W:0] re_wide = {in_re[IN_W-1], in_re};
  wire signed [    IN_W:0] im_wide = {in_im[IN_W-1], in_im};
  wire                     re_neg = in_re[IN_W-1];
  wire signed [    IN_W:0] re_half = re_neg ? -re_wide : re_wide;
  wire signed [    IN_W:0] im_half = re_neg ? -im_wide : im_wide;
  wire                     im_neg = im_half[IN_W];
  wire        [    IN_W:0] im_abs = im_neg ? -im_half : im_half;
  wire        [    IN_W:0] re_abs = re_half;
  wire                     swap = im_abs > re_abs;
  wire        [ VEC_W-1:0] fold_x = swap ? {1'b0, im_abs} : {1'b0, re_abs};
  wire        [ VEC_W-1:0] fold_y = swap ? {1'b0, re_abs} : {1'b0, im_abs};

  // left-align so that small vectors keep their resolution
  reg         [       4:0] lead;
  integer                  bit_index;

  always @(*) begin
    lead = 5'd0;
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (fold_x[bit_index]) begin
        lead = bit_index[4:0];
      end
    end
  end

  wire [4:0] norm_shift = (lead < IN_W - 2) ? (IN_W - 2 - lead) : 5'd0;

  // rotate by the step angle and keep the result when the angle is not passed
  wire [TAN_W-1:0] tan_value;

  npl_trk_tan u_tan (
      .step (step),
      .value(tan_value)
  );

  wire signed [VEC_W-1:0] vec_x_s = vec_x;
  wire signed [VEC_W-1:0] vec_y_s = vec_y;
  wire signed [PROD_W-1:0] prod_xt = vec_x_s * $signed({1'b0, tan_value});
  wire signed [PROD_W-1:0] prod_yt = vec_y_s * $signed({1'b0, tan_value});
  wire signed [PROD_W-1:0] xt = prod_xt >>> TAN_FRAC;
  wire signed [PROD_W-1:0] yt = prod_yt >>> TAN_FRAC;
  wire signed [VEC_W:0] next_x = vec_x_s + yt[VEC_W:0];
  wire signed [VEC_W:0] next_y = vec_y_s - xt[VEC_W:0];
  wire [ANG_W-1:0] step_angle = {{(ANG_W - 1) {1'b0}}, 1'b1} << (ANG_W - 4 - step);

  // unfold
  wire [ANG_W-1:0] octant_final = next_y[VEC_W] ? octant_angle : octant_angle + step_angle;
  wire [ANG_W-1:0] octant_out = flip_octant ? QUARTER - octant_final : octant_final;
  wire [ANG_W-1:0] sign_out = flip_sign ? -octant_out : octant_out;
  wire [ANG_W-1:0] half_out = flip_half ? sign_out + HALF : sign_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      step         <= 4'd0;
      vec_x        <= {VEC_W{1'b0}};
      vec_y        <= {VEC_W{1'b0}};
      octant_angle <= {ANG_W{1'b0}};
      flip_half    <= 1'b0;
      flip_sign    <= 1'b0;
      flip_octant  <= 1'b0;
      done         <= 1'b0;
      angle        <= {ANG_W{1'b0}};
    end else if (srst) begin
      state <= ST_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            vec_x        <= fold_x << norm_shift;
            vec_y        <= fold_y << norm_shift;
            flip_half    <= re_neg;
            flip_sign    <= im_neg;
            flip_octant  <= swap;
            octant_angle <= {ANG_W{1'b0}};
            step         <= 4'd0;
            state        <= ST_STEP;
          end
        end
        default: begin
          if (!next_y[VEC_W]) begin
            vec_x        <= next_x[VEC_W-1:0];
            vec_y        <= next_y[VEC_W-1:0];
            octant_angle <= octant_angle + step_angle;
          end
          if (step == STEPS - 1) begin
            state <= ST_IDLE;
            done  <= 1'b1;
            angle <= half_out;
          end else begin
            step <= step + 4'd1;
          end
        end
      endcase
    end
  end

endmodule
