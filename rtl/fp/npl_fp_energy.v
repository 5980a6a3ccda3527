module npl_fp_energy #(
    parameter CW = 16
) (
    input  wire                     clk,
    input  wire signed [       6:0] phi,
    input  wire        [  5*CW-1:0] h_i,
    input  wire        [  5*CW-1:0] h_q,
    output reg         [2*(CW+3):0] energy
);

  localparam R_W = 14;
  localparam PROD_W = CW + R_W;
  localparam SUM_W = PROD_W + 3;
  localparam RED_SHIFT = 14;
  localparam RED_W = SUM_W - RED_SHIFT;

  // reference pulse at the five taps around the first path, then the products
  wire [R_W-1:0] ref_value[0:4];
  reg signed [PROD_W-1:0] prod_i_e1[0:4];
  reg signed [PROD_W-1:0] prod_q_e1[0:4];
  genvar tap_g;
  generate
    for (tap_g = 0; tap_g < 5; tap_g = tap_g + 1) begin : g_tap
      wire [2:0] tap = tap_g;
      wire [9:0] index = {tap, 7'd63 - phi[6:0]};
      npl_fp_pulse u_pulse (
          .index(index),
          .value(ref_value[tap_g])
      );
      always @(posedge clk) begin
        prod_i_e1[tap_g] <= $signed(h_i[tap_g*CW+:CW]) * $signed(ref_value[tap_g]);
        prod_q_e1[tap_g] <= $signed(h_q[tap_g*CW+:CW]) * $signed(ref_value[tap_g]);
      end
    end
  endgenerate

  // sums, reduced
  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  wire signed [SUM_W-1:0] sum_i = widen(
      prod_i_e1[0]
  ) + widen(
      prod_i_e1[1]
  ) + widen(
      prod_i_e1[2]
  ) + widen(
      prod_i_e1[3]
  ) + widen(
      prod_i_e1[4]
  );
  wire signed [SUM_W-1:0] sum_q = widen(
      prod_q_e1[0]
  ) + widen(
      prod_q_e1[1]
  ) + widen(
      prod_q_e1[2]
  ) + widen(
      prod_q_e1[3]
  ) + widen(
      prod_q_e1[4]
  );
  reg signed [RED_W-1:0] sum_i_e2;
  reg signed [RED_W-1:0] sum_q_e2;

  always @(posedge clk) begin
    sum_i_e2 <= sum_i[SUM_W-1:RED_SHIFT];
    sum_q_e2 <= sum_q[SUM_W-1:RED_SHIFT];
  end

  wire unused_low = &{1'b0, sum_i[RED_SHIFT-1:0], sum_q[RED_SHIFT-1:0]};

  // energy
  wire [2*RED_W-1:0] sq_i = sum_i_e2 * sum_i_e2;
  wire [2*RED_W-1:0] sq_q = sum_q_e2 * sum_q_e2;

  always @(posedge clk) energy <= {1'b0, sq_i} + {1'b0, sq_q};

endmodule
