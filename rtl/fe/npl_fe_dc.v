module npl_fe_dc #(
    parameter SAMPLE_W = 10,
    parameter LANES    = 8,
    parameter FRAC_W   = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       srst,
    input  wire                       enable,
    input  wire                       update,
    input  wire [                3:0] block_log2,
    input  wire [                3:0] leak_shift,
    input  wire [ LANES*SAMPLE_W-1:0] sample,
    output reg  [SAMPLE_W+FRAC_W-1:0] level
);

  localparam LANE_SUM_W = SAMPLE_W + 3;
  localparam BLOCK_SUM_W = LANE_SUM_W + 15;
  localparam LEVEL_W = SAMPLE_W + FRAC_W;

  integer lane;

  // lane sum
  reg signed [LANE_SUM_W-1:0] lane_sum;
  reg signed [LANE_SUM_W-1:0] lane_sum_s1;

  always @(*) begin
    lane_sum = {LANE_SUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_sum = lane_sum + {{3{sample[lane*SAMPLE_W+SAMPLE_W-1]}}, sample[lane*SAMPLE_W+:SAMPLE_W]};
    end
  end

  always @(posedge clk) begin
    lane_sum_s1 <= lane_sum;
  end

  // block sum and cycle count
  reg        [           14:0] cycle_count;
  reg signed [BLOCK_SUM_W-1:0] block_sum;
  reg signed [BLOCK_SUM_W-1:0] block_total;
  reg                          block_done;
  wire       [           14:0] block_last = (15'd1 << block_log2) - 15'd1;
  wire                         block_end = update && (cycle_count == block_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 15'd0;
      block_sum   <= {BLOCK_SUM_W{1'b0}};
      block_total <= {BLOCK_SUM_W{1'b0}};
      block_done  <= 1'b0;
    end else if (srst) begin
      cycle_count <= 15'd0;
      block_sum   <= {BLOCK_SUM_W{1'b0}};
      block_total <= {BLOCK_SUM_W{1'b0}};
      block_done  <= 1'b0;
    end else begin
      block_done <= block_end;
      if (update) begin
        if (block_end) begin
          cycle_count <= 15'd0;
          block_sum   <= {BLOCK_SUM_W{1'b0}};
          block_total <= block_sum + {{15{lane_sum_s1[LANE_SUM_W-1]}}, lane_sum_s1};
        end else begin
          cycle_count <= cycle_count + 15'd1;
          block_sum   <= block_sum + {{15{lane_sum_s1[LANE_SUM_W-1]}}, lane_sum_s1};
        end
      end
    end
  end

  // block mean with FRAC_W fraction bits, then the leaky average
  reg signed [BLOCK_SUM_W-1:0] block_mean;
  reg mean_vld;
  wire signed [LEVEL_W+1:0] level_error = block_mean[LEVEL_W+1:0] - {{2{level[LEVEL_W-1]}}, level};
  wire signed [LEVEL_W+1:0] level_step = level_error >>> leak_shift;
  wire signed [LEVEL_W+1:0] level_next = {{2{level[LEVEL_W-1]}}, level} + level_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_mean <= {BLOCK_SUM_W{1'b0}};
      mean_vld   <= 1'b0;
      level      <= {LEVEL_W{1'b0}};
    end else if (srst || !enable) begin
      block_mean <= {BLOCK_SUM_W{1'b0}};
      mean_vld   <= 1'b0;
      level      <= {LEVEL_W{1'b0}};
    end else begin
      mean_vld   <= block_done;
      block_mean <= block_total >>> (block_log2 + 4'd3 - FRAC_W);
      if (mean_vld) begin
        level <= level_next[LEVEL_W-1:0];
      end
    end
  end

endmodule
