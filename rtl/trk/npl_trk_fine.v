module npl_trk_fine #(
    parameter ANG_W = 16,
    parameter X_W   = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    restart,
    input  wire                    fine_mode,
    input  wire                    det_strong,
    input  wire                    long_preamble,
    input  wire                    half_segment,
    input  wire                    fine_d8,
    input  wire [             1:0] fine_pairs_log2,
    input  wire [             3:0] zk_skip,
    input  wire [             9:0] symbol_samples,
    input  wire                    zk_vld,
    input  wire                    block_end,
    input  wire                    adjust_vld,
    input  wire                    push,
    input  wire                    slip,
    input  wire [       ANG_W-1:0] angle,
    input  wire [         X_W-1:0] index,
    input  wire                    part_take,
    input  wire                    feed_start,
    input  wire                    feed_step,
    input  wire [             7:0] zk_age,
    input  wire [            23:0] freq_step,
    output wire [             2:0] timing_length,
    output wire [             3:0] skip_set,
    output wire                    timing_open,
    output wire                    deadline,
    output reg                     taken,
    output wire                    pairs_any,
    output wire                    last_pair,
    output reg signed [ANG_W+3:0]  sum,
    output wire signed [ANG_W+3:0] mean,
    output reg  [            17:0] pair_recip,
    output wire [             5:0] d_log2,
    output wire                    feeding,
    output reg  [            23:0] feed_df,
    output reg  [            13:0] feed_time,
    output wire [       ANG_W-1:0] feed_angle,
    output wire [         X_W-1:0] feed_index
);

  // samples from the centre of a correlation window to its z_k, less half a symbol
  localparam [9:0] ZK_LATENCY = 10'd160;
  localparam [5:0] DEADLINE_SPARE = 6'd3;
  // at P = 124 the last correction lands after the first fine z_k and costs one more
  localparam [9:0] SHORT_SYMBOL = 10'd200;

  integer k;

  reg [ANG_W-1:0] ring[0:7];
  reg [3:0] ring_count;
  reg [3:0] pairs;
  reg [X_W-1:0] last_index;
  reg [3:0] count;
  reg [13:0] ring_span;
  reg [3:0] feed_left;
  reg [2:0] feed_pos;
  reg [1:0] timing_left;
  reg [5:0] fine_left;

  // pair spacing and count
  // A strong detection and the short-preamble settings take the single-pair lock phase, a strong one
  // over consecutive symbols. D spans about 2,032 samples, so long symbols take half the spacing.
  // A strong detection on a long preamble averages eight consecutive pairs, because the preamble bank
  // keeps the error of the estimate over every committed symbol.
  wire single = det_strong || fine_pairs_log2 == 2'd0;
  wire consecutive = det_strong && long_preamble;
  wire [3:0] fine_d = det_strong ? 4'd1 : single ? (half_segment ? 4'd1 : 4'd2) : fine_d8 ? 4'd8
                    : half_segment ? 4'd2 : 4'd4;
  assign d_log2 = det_strong ? 6'd0 : single ? (half_segment ? 6'd0 : 6'd1) : fine_d8 ? 6'd3
                : half_segment ? 6'd1 : 6'd2;
  wire [3:0] fine_m = consecutive ? 4'd8 : single ? 4'd1 : 4'd1 << fine_pairs_log2;
  wire [1:0] mean_shift = consecutive ? 2'd3 : single ? 2'd0 : fine_pairs_log2;

  wire signed [ANG_W-1:0] step = $signed(angle - ring[fine_d-1]);
  wire signed [ANG_W+3:0] sum_next = sum + {{4{step[ANG_W-1]}}, step};
  assign mean = sum_next >>> mean_shift;

  wire ring_full = (ring_count >= fine_d);
  wire fine_last = (pairs + 4'd1 == fine_m);
  assign last_pair = ring_full && fine_last;
  assign pairs_any = (pairs != 4'd0);

  // lock phase: timing blocks, then fine pairs, with a deadline counted in z_k from the coarse step
  wire [1:0] timing_blocks_set = single ? 2'd1 : 2'd2;
  assign timing_length = det_strong ? 3'd1 : single ? 3'd2 : 3'd4;
  assign skip_set = det_strong ? 4'd0 : zk_skip;
  wire [5:0] deadline_set = {2'd0, skip_set} + (single ? {3'd0, timing_length} : {2'd0, timing_length, 1'b0})
                          + {2'd0, fine_d} + {2'd0, fine_m} + DEADLINE_SPARE + {5'd0, symbol_samples < SHORT_SYMBOL};
  assign timing_open = (timing_left != 2'd0);
  assign deadline = (fine_left == 6'd0);

  assign feeding = (feed_left != 4'd0);
  assign feed_angle = ring[feed_pos];
  assign feed_index = last_index - {{(X_W - 3) {1'b0}}, feed_pos};

  // 1/n in 2^-16 for the mean of the pairs taken by the deadline
  always @(*) begin
    case (pairs[2:0])
      3'd1: pair_recip = 18'd65536;
      3'd2: pair_recip = 18'd32768;
      3'd3: pair_recip = 18'd21845;
      3'd4: pair_recip = 18'd16384;
      3'd5: pair_recip = 18'd13107;
      3'd6: pair_recip = 18'd10923;
      default: pair_recip = 18'd9362;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < 8; k = k + 1) begin
        ring[k] <= {ANG_W{1'b0}};
      end
      ring_count  <= 4'd0;
      pairs       <= 4'd0;
      sum         <= {(ANG_W + 4) {1'b0}};
      last_index  <= {X_W{1'b0}};
      count       <= 4'd0;
      ring_span   <= 14'd0;
      feed_left   <= 4'd0;
      feed_pos    <= 3'd0;
      feed_df     <= 24'd0;
      feed_time   <= 14'd0;
      timing_left <= 2'd0;
      fine_left   <= 6'd0;
      taken       <= 1'b0;
    end else if (clear) begin
      feed_left <= 4'd0;
    end else begin
      if (zk_vld && fine_mode && fine_left != 6'd0) begin
        fine_left <= fine_left - 6'd1;
      end
      if (block_end && timing_left != 2'd0) begin
        timing_left <= timing_left - 2'd1;
      end

      if (restart) begin
        timing_left <= timing_blocks_set;
        fine_left   <= deadline_set;
        taken       <= 1'b0;
        ring_count  <= 4'd0;
        pairs       <= 4'd0;
        sum         <= {(ANG_W + 4) {1'b0}};
        count       <= 4'd0;
        ring_span   <= 14'd0;
      end

      // the window moved, so the next pair starts after it
      if (slip) begin
        ring_count <= 4'd0;
        count      <= 4'd0;
        ring_span  <= 14'd0;
      end

      // without a timing measurement the pairs start at once
      if (push) begin
        timing_left <= 2'd0;
        for (k = 1; k < 8; k = k + 1) begin
          ring[k] <= ring[k-1];
        end
        ring[0] <= angle;
        last_index <= index;
        if (count != 4'd8) begin
          count     <= count + 4'd1;
          ring_span <= (count == 4'd0) ? 14'd0 : ring_span + {4'd0, symbol_samples};
        end
        if (!ring_full) begin
          ring_count <= ring_count + 4'd1;
        end else begin
          sum   <= sum_next;
          pairs <= pairs + 4'd1;
          if (fine_last) begin
            taken <= 1'b1;
          end
        end
      end

      // fine-stage angles enter the fit oldest first
      if (feed_step) begin
        feed_left <= feed_left - 4'd1;
        feed_pos  <= feed_pos - 3'd1;
        feed_time <= feed_time - {4'd0, symbol_samples};
      end

      if (feed_start) begin
        feed_df   <= freq_step;
        feed_left <= count;
        feed_pos  <= count[2:0] - 3'd1;
        feed_time <= ring_span + {3'd0, zk_age, 3'd0} + 14'd8 + {5'd0, symbol_samples[9:1]} + {4'd0, ZK_LATENCY};
      end

      if (part_take) begin
        taken <= 1'b1;
      end

      // a correction moves the window, so no pair may straddle it
      if (adjust_vld && fine_mode) begin
        ring_count <= 4'd0;
        count      <= 4'd0;
        ring_span  <= 14'd0;
        pairs      <= 4'd0;
        sum        <= {(ANG_W + 4) {1'b0}};
      end
    end
  end

endmodule
