module npl_fe_clip #(
    parameter ADC_WIDTH = 6,
    parameter LANES     = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       srst,
    input  wire                       enable,
    input  wire [                3:0] window_log2,
    input  wire [               15:0] threshold,
    input  wire [LANES*ADC_WIDTH-1:0] adc_i,
    input  wire [LANES*ADC_WIDTH-1:0] adc_q,
    output reg                        clip_evt,
    output reg  [               15:0] clip_count,
    output reg  [               15:0] clip_windows
);

  localparam RAILS = 2 * LANES;
  localparam [ADC_WIDTH-1:0] FULL_POS = {1'b0, {(ADC_WIDTH - 1) {1'b1}}};
  localparam [ADC_WIDTH-1:0] FULL_NEG = {1'b1, {(ADC_WIDTH - 1) {1'b0}}};

  integer rail;

  // full-scale flags
  reg [RAILS-1:0] full;
  reg [RAILS-1:0] full_s1;

  always @(*) begin
    for (rail = 0; rail < LANES; rail = rail + 1) begin
      full[2*rail]   = (adc_i[rail*ADC_WIDTH+:ADC_WIDTH] == FULL_POS) || (adc_i[rail*ADC_WIDTH+:ADC_WIDTH] == FULL_NEG);
      full[2*rail+1] = (adc_q[rail*ADC_WIDTH+:ADC_WIDTH] == FULL_POS) || (adc_q[rail*ADC_WIDTH+:ADC_WIDTH] == FULL_NEG);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_s1 <= {RAILS{1'b0}};
    end else begin
      full_s1 <= enable ? full : {RAILS{1'b0}};
    end
  end

  // count in two levels
  reg [2:0] quad_count[0:3];
  reg [2:0] quad_count_s2[0:3];
  reg [4:0] cycle_count_s3;
  integer quad;

  always @(*) begin
    for (quad = 0; quad < 4; quad = quad + 1) begin
      quad_count[quad] = {2'b00, full_s1[4*quad]} + {2'b00, full_s1[4*quad+1]} + {2'b00, full_s1[4*quad+2]} + {2'b00, full_s1[4*quad+3]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (quad = 0; quad < 4; quad = quad + 1) begin
        quad_count_s2[quad] <= 3'd0;
      end
      cycle_count_s3 <= 5'd0;
    end else begin
      for (quad = 0; quad < 4; quad = quad + 1) begin
        quad_count_s2[quad] <= quad_count[quad];
      end
      cycle_count_s3 <= {2'b00, quad_count_s2[0]} + {2'b00, quad_count_s2[1]} + {2'b00, quad_count_s2[2]} + {2'b00, quad_count_s2[3]};
    end
  end

  // window accumulation
  reg  [11:0] window_cycle;
  reg  [16:0] window_sum;
  reg  [ 2:0] enable_pipe;
  wire [11:0] window_last = (12'd1 << window_log2) - 12'd1;
  wire        counting = enable_pipe[2];
  wire [16:0] window_total = window_sum + {12'd0, cycle_count_s3};
  wire [15:0] window_count = window_total[16] ? 16'hFFFF : window_total[15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_pipe  <= 3'd0;
      window_cycle <= 12'd0;
      window_sum   <= 17'd0;
      clip_evt     <= 1'b0;
      clip_count   <= 16'd0;
      clip_windows <= 16'd0;
    end else if (srst) begin
      enable_pipe  <= 3'd0;
      window_cycle <= 12'd0;
      window_sum   <= 17'd0;
      clip_evt     <= 1'b0;
      clip_count   <= 16'd0;
      clip_windows <= 16'd0;
    end else begin
      enable_pipe <= {enable_pipe[1:0], enable};
      clip_evt    <= 1'b0;
      if (!counting) begin
        window_cycle <= 12'd0;
        window_sum   <= 17'd0;
      end else if (window_cycle == window_last) begin
        window_cycle <= 12'd0;
        window_sum   <= 17'd0;
        clip_count   <= window_count;
        if (window_count > threshold) begin
          clip_evt <= 1'b1;
          if (clip_windows != 16'hFFFF) begin
            clip_windows <= clip_windows + 16'd1;
          end
        end
      end else begin
        window_cycle <= window_cycle + 12'd1;
        window_sum   <= window_total;
      end
    end
  end

endmodule
