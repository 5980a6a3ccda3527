module npl_trk_align #(
    parameter LANES    = 8,
    parameter SAMPLE_W = 10,
    parameter TAP_W    = 10,
    parameter DEPTH    = 64,
    parameter DRIFT_W  = 42
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      srst,
    input  wire                      in_vld,
    input  wire [LANES*SAMPLE_W-1:0] in_i,
    input  wire [LANES*SAMPLE_W-1:0] in_q,
    input  wire [         TAP_W-1:0] period,
    input  wire [               7:0] preamble_len,
    input  wire                      lock_req,
    input  wire [         TAP_W-1:0] det_tap,
    input  wire [         TAP_W-1:0] peak_tap,
    input  wire                      release_lock,
    input  wire [       DRIFT_W-1:0] drift_rate,
    input  wire                      adjust_vld,
    input  wire [       DRIFT_W-1:0] adjust,
    input  wire                      place,
    output reg                       locked,
    output reg                       out_vld,
    output reg  [LANES*SAMPLE_W-1:0] out_i,
    output reg  [LANES*SAMPLE_W-1:0] out_q,
    output reg  [         TAP_W-1:0] out_tap,
    output reg                       slip,
    output reg                       slip_dir,
    output reg  [               6:0] fill,
    output reg                       overflow,
    output reg  [    DRIFT_W-33:0] drift_mid,
    output reg                       window_slip
);

  localparam SRC_N = LANES + 1;
  localparam SPAN = DEPTH + LANES;
  localparam CW = 2 * SAMPLE_W;
  localparam [6:0] FILL_MAX = DEPTH;
  localparam [DRIFT_W-1:0] ONE_SAMPLE = {{(DRIFT_W - 41) {1'b0}}, 1'b1, 40'd0};
  localparam [DRIFT_W-1:0] HALF_SAMPLE = {{(DRIFT_W - 40) {1'b0}}, 1'b1, 39'd0};

  // one conditional subtraction brings a sum of two grid positions back into the period
  function [TAP_W-1:0] wrap;
    input [TAP_W:0] value;
    input [TAP_W-1:0] limit;
    reg [TAP_W-1:0] reduced;
    begin
      reduced = value[TAP_W-1:0] - limit;
      wrap = (value >= {1'b0, limit}) ? reduced : value[TAP_W-1:0];
    end
  endfunction

  integer             k;

  reg     [TAP_W-1:0] head_tap;

  // relabel offset, taken one cycle ahead of the realignment
  reg                 align_now;
  reg     [TAP_W-1:0] relabel;
  wire    [  TAP_W:0] relabel_raw = {1'b0, peak_tap} + {1'b0, period} - {1'b0, det_tap};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_now <= 1'b0;
      relabel   <= {TAP_W{1'b0}};
    end else if (srst) begin
      align_now <= 1'b0;
      relabel   <= {TAP_W{1'b0}};
    end else begin
      align_now <= lock_req;
      if (lock_req) begin
        relabel <= wrap(relabel_raw, period);
      end
    end
  end

  // grid position of the next input sample, and the lanes dropped to put a symbol start on lane 0
  wire [2:0] grid_mask = period[2] ? 3'b011 : 3'b111;
  wire [TAP_W:0] next_label_raw = {1'b0, head_tap} + {{(TAP_W - 6) {1'b0}}, fill};
  wire [TAP_W-1:0] next_label = wrap(next_label_raw, period);
  wire [TAP_W:0] moved_raw = {1'b0, next_label} + {1'b0, relabel};
  wire [TAP_W-1:0] moved = wrap(moved_raw, period);
  wire [2:0] skip = (3'd0 - moved[2:0]) & grid_mask;
  wire [TAP_W:0] aligned_raw = {1'b0, moved} + {{(TAP_W - 2) {1'b0}}, skip};
  wire [TAP_W-1:0] aligned = wrap(aligned_raw, period);

  // slip decision from the drift, applied to the next word
  reg signed [DRIFT_W-1:0] drift;
  reg slip_pending;
  reg slip_pending_drop;
  wire signed [DRIFT_W-1:0] drift_next = drift + (in_vld ? $signed(drift_rate) : {DRIFT_W{1'b0}}) +
                                        (adjust_vld ? $signed(adjust) : {DRIFT_W{1'b0}});

  // sweep of the preamble at this rate, 1.25 samples or more
  localparam [33:0] SWEEP_LONG = 34'd10 << 20;
  reg  [17:0] span;
  reg         sweep_long;
  wire [DRIFT_W-1:0] rate_mag = drift_rate[DRIFT_W-1] ? -drift_rate : drift_rate;
  wire [15:0] rate_top = (|rate_mag[DRIFT_W-1:36]) ? 16'hFFFF : rate_mag[35:20];
  wire [33:0] sweep = {18'd0, rate_top} * {16'd0, span};
  wire unused_rate = &{1'b0, rate_mag[19:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span       <= 18'd0;
      sweep_long <= 1'b0;
    end else begin
      span       <= {{(18 - TAP_W) {1'b0}}, period} * {10'd0, preamble_len};
      sweep_long <= sweep >= SWEEP_LONG;
    end
  end

  // After the fine step d runs in [-1, +1/2). A rising d of zero or more is lowered by a sample once,
  // so that the accumulation starts half a sample from the edge it moves toward. A preamble that sweeps
  // 1.25 samples or more keeps the lock phase's interval, because a first period of up to 1.5 samples
  // would leave an uneven mix of positions in its CIR.
  reg wide;
  reg place_due;
  wire place_now = place_due && in_vld && !slip_pending;
  wire widen = place_now && !sweep_long;
  wire lower = widen && !drift_rate[DRIFT_W-1];
  wire over_high = lower ? !drift_next[DRIFT_W-1] : (drift_next >= $signed(HALF_SAMPLE));
  wire under_low = (wide || widen) ? (drift_next < -$signed(ONE_SAMPLE)) : (drift_next < -$signed(HALF_SAMPLE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift             <= {DRIFT_W{1'b0}};
      slip_pending      <= 1'b0;
      slip_pending_drop <= 1'b0;
      wide              <= 1'b0;
      place_due         <= 1'b0;
    end else if (srst || !locked || align_now) begin
      drift             <= {DRIFT_W{1'b0}};
      slip_pending      <= 1'b0;
      slip_pending_drop <= 1'b0;
      wide              <= 1'b0;
      place_due         <= 1'b0;
    end else begin
      if (place_now) begin
        wide      <= !sweep_long;
        place_due <= 1'b0;
      end else if (place) begin
        place_due <= 1'b1;
      end

      if (in_vld || adjust_vld) begin
        if (slip_pending || !in_vld) begin
          slip_pending <= slip_pending && !in_vld;
          drift        <= drift_next;
        end else if (over_high) begin
          slip_pending      <= 1'b1;
          slip_pending_drop <= 1'b0;
          drift             <= drift_next - $signed(ONE_SAMPLE);
        end else if (under_low) begin
          slip_pending      <= 1'b1;
          slip_pending_drop <= 1'b1;
          drift             <= drift_next + $signed(ONE_SAMPLE);
        end else begin
          drift <= drift_next;
        end
      end
    end
  end

  // new samples of this cycle: the word, less a dropped or skipped lane, or with its last lane twice
  wire do_slip = locked && in_vld && slip_pending && !align_now;
  wire do_drop = do_slip && slip_pending_drop;
  wire do_repeat = do_slip && !slip_pending_drop;
  wire [     3:0] write_count = !in_vld ? 4'd0 : align_now ? 4'd8 - {1'b0, skip} : do_drop ? 4'd7 : do_repeat ? 4'd9 : 4'd8;
  wire [6:0] base = align_now ? 7'd0 : fill;
  wire [7:0] total = {1'b0, base} + {4'd0, write_count};
  wire emit = total >= 8'd8;
  reg [CW-1:0] source[0:SRC_N-1];
  reg [CW-1:0] buffer[0:DEPTH-1];
  reg [CW-1:0] joined[0:SPAN-1];

  always @(*) begin
    for (k = 0; k < SRC_N; k = k + 1) begin
      if (align_now) begin
        source[k] = (k + {29'd0, skip} < LANES) ? {in_q[((k+{29'd0, skip})&(LANES-1))*SAMPLE_W+:SAMPLE_W], in_i[((k+{29'd0, skip})&(LANES-1))*SAMPLE_W+:SAMPLE_W]} : {CW{1'b0}};
      end else if (k < LANES) begin
        source[k] = {in_q[k*SAMPLE_W+:SAMPLE_W], in_i[k*SAMPLE_W+:SAMPLE_W]};
      end else begin
        source[k] = {in_q[(LANES-1)*SAMPLE_W+:SAMPLE_W], in_i[(LANES-1)*SAMPLE_W+:SAMPLE_W]};
      end
    end
    for (k = 0; k < SPAN; k = k + 1) begin
      if (k < {25'd0, base}) begin
        joined[k] = buffer[k];
      end else if (k - {25'd0, base} < SRC_N) begin
        joined[k] = source[k-{25'd0, base}];
      end else begin
        joined[k] = {CW{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      buffer[k] <= emit ? joined[k+LANES] : joined[k];
    end
    if (emit) begin
      for (k = 0; k < LANES; k = k + 1) begin
        out_i[k*SAMPLE_W+:SAMPLE_W] <= joined[k][SAMPLE_W-1:0];
        out_q[k*SAMPLE_W+:SAMPLE_W] <= joined[k][CW-1:SAMPLE_W];
      end
    end
  end

  // fill level, grid and lock state
  wire [TAP_W-1:0] word_tap = align_now ? aligned : head_tap;
  wire [  TAP_W:0] tap_step_raw = {1'b0, word_tap} + (emit ? {{(TAP_W - 3) {1'b0}}, 4'd8} : {(TAP_W + 1) {1'b0}});
  wire [TAP_W-1:0] tap_next = wrap(tap_step_raw, period);
  wire [7:0] fill_raw = emit ? total - 8'd8 : total;

  // The drift is latched as the middle of the correlation window of the next z_k leaves, half a symbol
  // after the peak tap, and a window that took a slip is flagged as the peak tap passes again.
  reg  [TAP_W-1:0] mid_tap;
  reg              slip_seen;
  wire [TAP_W:0] mid_raw = {1'b0, peak_tap} + {2'b00, period[TAP_W-1:1]};
  wire [TAP_W:0] mid_gap_raw = {1'b0, mid_tap} + {1'b0, period} - {1'b0, word_tap};
  wire [TAP_W-1:0] mid_gap = wrap(mid_gap_raw, period);
  wire [TAP_W:0] peak_gap_raw = {1'b0, peak_tap} + {1'b0, period} - {1'b0, word_tap};
  wire [TAP_W-1:0] peak_gap = wrap(peak_gap_raw, period);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_tap     <= {TAP_W{1'b0}};
      drift_mid   <= {(DRIFT_W - 32) {1'b0}};
      slip_seen   <= 1'b0;
      window_slip <= 1'b0;
    end else begin
      mid_tap <= wrap(mid_raw, period);
      if (srst || !locked) begin
        drift_mid   <= {(DRIFT_W - 32) {1'b0}};
        slip_seen   <= 1'b0;
        window_slip <= 1'b0;
      end else begin
        if (emit && mid_gap < LANES) begin
          drift_mid <= drift[DRIFT_W-1:32];
        end
        if (emit && peak_gap < LANES) begin
          window_slip <= slip_seen || do_slip;
          slip_seen   <= 1'b0;
        end else if (do_slip) begin
          slip_seen <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked   <= 1'b0;
      fill     <= 7'd0;
      out_vld  <= 1'b0;
      head_tap <= {TAP_W{1'b0}};
      out_tap  <= {TAP_W{1'b0}};
      slip     <= 1'b0;
      slip_dir <= 1'b0;
      overflow <= 1'b0;
    end else if (srst) begin
      locked   <= 1'b0;
      fill     <= 7'd0;
      out_vld  <= 1'b0;
      head_tap <= {TAP_W{1'b0}};
      out_tap  <= {TAP_W{1'b0}};
      slip     <= 1'b0;
      slip_dir <= 1'b0;
      overflow <= 1'b0;
    end else if (release_lock && locked) begin
      locked  <= 1'b0;
      fill    <= 7'd0;
      out_vld <= 1'b0;
      slip    <= 1'b0;
    end else begin
      out_vld  <= emit;
      slip     <= do_slip;
      slip_dir <= do_slip ? do_drop : slip_dir;
      if (align_now) begin
        locked <= 1'b1;
      end
      if (fill_raw > {1'b0, FILL_MAX}) begin
        fill     <= FILL_MAX;
        overflow <= 1'b1;
      end else begin
        fill <= fill_raw[6:0];
      end
      if (emit) begin
        out_tap  <= word_tap;
        head_tap <= tap_next;
      end else if (align_now) begin
        head_tap <= aligned;
      end
    end
  end

endmodule
