module npl_fe_agc #(
    parameter ADC_WIDTH = 6,
    parameter LANES     = 8,
    parameter GAIN_W    = 6
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       srst,
    input  wire                       enable,
    input  wire                       measure,
    input  wire                       freeze,
    input  wire [                3:0] window_log2,
    input  wire [               15:0] power_high,
    input  wire [               15:0] power_low,
    input  wire [         GAIN_W-1:0] gain_init,
    input  wire [         GAIN_W-1:0] gain_min,
    input  wire [         GAIN_W-1:0] gain_max,
    input  wire [LANES*ADC_WIDTH-1:0] adc_i,
    input  wire [LANES*ADC_WIDTH-1:0] adc_q,
    output reg  [         GAIN_W-1:0] gain,
    output reg  [               15:0] power_mean
);

  localparam SCALE = 8 - ADC_WIDTH;
  localparam SQUARE_W = 15;
  localparam PAIR_W = 17;
  localparam CYCLE_W = 19;
  localparam WINDOW_W = CYCLE_W + 13;
  localparam [GAIN_W-1:0] GAIN_RESET = 6'd32;

  integer lane;

  // squares on the 8-bit scale
  reg [SQUARE_W-1:0] square_s1[0:2*LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_square
      wire signed [ 7:0] scaled_i = {adc_i[g*ADC_WIDTH+:ADC_WIDTH], {SCALE{1'b0}}};
      wire signed [ 7:0] scaled_q = {adc_q[g*ADC_WIDTH+:ADC_WIDTH], {SCALE{1'b0}}};
      wire signed [15:0] square_i = scaled_i * scaled_i;
      wire signed [15:0] square_q = scaled_q * scaled_q;

      always @(posedge clk) begin
        square_s1[2*g]   <= square_i[SQUARE_W-1:0];
        square_s1[2*g+1] <= square_q[SQUARE_W-1:0];
      end
    end
  endgenerate

  // adder tree
  reg [ PAIR_W-1:0] pair_s2  [0:LANES-1];
  reg [CYCLE_W-1:0] cycle_s3;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pair_s2[lane] <= {2'b00, square_s1[2*lane]} + {2'b00, square_s1[2*lane+1]};
    end
    cycle_s3 <= {2'b00, pair_s2[0]} + {2'b00, pair_s2[1]} + {2'b00, pair_s2[2]} + {2'b00, pair_s2[3]}
              + {2'b00, pair_s2[4]} + {2'b00, pair_s2[5]} + {2'b00, pair_s2[6]} + {2'b00, pair_s2[7]};
  end

  // window accumulation
  reg  [         2:0] measure_pipe;
  reg  [        11:0] window_cycle;
  reg  [WINDOW_W-1:0] window_sum;
  reg                 window_done;
  wire [        11:0] window_last = (12'd1 << window_log2) - 12'd1;
  wire [WINDOW_W-1:0] window_total = window_sum + {{(WINDOW_W - CYCLE_W) {1'b0}}, cycle_s3};
  wire [WINDOW_W-1:0] window_scaled = window_total >> (window_log2 + 4'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_pipe <= 3'd0;
      window_cycle <= 12'd0;
      window_sum   <= {WINDOW_W{1'b0}};
      window_done  <= 1'b0;
      power_mean   <= 16'd0;
    end else if (srst) begin
      measure_pipe <= 3'd0;
      window_cycle <= 12'd0;
      window_sum   <= {WINDOW_W{1'b0}};
      window_done  <= 1'b0;
      power_mean   <= 16'd0;
    end else begin
      measure_pipe <= {measure_pipe[1:0], measure};
      window_done  <= 1'b0;
      if (!measure_pipe[2]) begin
        window_cycle <= 12'd0;
        window_sum   <= {WINDOW_W{1'b0}};
      end else if (window_cycle == window_last) begin
        window_cycle <= 12'd0;
        window_sum   <= {WINDOW_W{1'b0}};
        window_done  <= 1'b1;
        power_mean   <= (|window_scaled[WINDOW_W-1:16]) ? 16'hFFFF : window_scaled[15:0];
      end else begin
        window_cycle <= window_cycle + 12'd1;
        window_sum   <= window_total;
      end
    end
  end

  // gain step with hysteresis
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= GAIN_RESET;
    end else if (srst || !enable) begin
      gain <= gain_init;
    end else begin
      if (window_done && !freeze) begin
        if (power_mean > power_high && gain > gain_min) begin
          gain <= gain - 1'b1;
        end else if (power_mean < power_low && gain < gain_max) begin
          gain <= gain + 1'b1;
        end
      end
    end
  end

endmodule
