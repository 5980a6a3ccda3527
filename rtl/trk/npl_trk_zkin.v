module npl_trk_zkin (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        clear,
    input  wire        tracking,
    input  wire        restart,
    input  wire        take,
    input  wire        osc_change,
    input  wire [ 9:0] symbol_samples,
    input  wire        zk_vld,
    input  wire [21:0] zk_i,
    input  wire [21:0] zk_q,
    input  wire        zk_commit,
    input  wire [21:0] zk_diff_i,
    input  wire [21:0] zk_diff_q,
    input  wire [21:0] zk_noise_i,
    input  wire [21:0] zk_noise_q,
    input  wire        zk_split,
    input  wire [ 9:0] drift_mid,
    input  wire        window_slip,
    output reg         pending,
    output reg         missed,
    output reg  [21:0] hold_i,
    output reg  [21:0] hold_q,
    output reg         hold_commit,
    output reg  [ 7:0] hold_index,
    output reg  [21:0] hold_di,
    output reg  [21:0] hold_dq,
    output reg  [ 9:0] hold_mid,
    output reg  [21:0] hold_ni,
    output reg  [21:0] hold_nq,
    output reg         hold_use,
    output reg         hold_slip,
    output reg         hold_split,
    output reg  [ 7:0] symbol_index,
    output reg  [ 7:0] zk_age
);

  // A z_k whose window began before an oscillator change mixes two frequencies. Every z_k that arrives
  // within one symbol and the correlator and peak-window latency of a change is dropped, whatever the
  // phase of the change within the symbol, and ZK_SKIP counts the ones after that.
  localparam [7:0] ZK_SETTLE = 8'd12;
  reg  [7:0] settle_left;

  wire [7:0] index_next = (symbol_index == 8'hFF) ? symbol_index : symbol_index + 8'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_left <= 8'd0;
    end else if (osc_change) begin
      settle_left <= {1'b0, symbol_samples[9:3]} + {7'd0, |symbol_samples[2:0]} + ZK_SETTLE;
    end else if (settle_left != 8'd0) begin
      settle_left <= settle_left - 8'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zk_age <= 8'd0;
    end else if (zk_vld) begin
      zk_age <= 8'd0;
    end else if (zk_age != 8'hFF) begin
      zk_age <= zk_age + 8'd1;
    end
  end

  // a z_k waits here while the sequencer is busy, and the one after it is counted as missed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= 1'b0;
      missed       <= 1'b0;
      hold_i       <= 22'd0;
      hold_q       <= 22'd0;
      hold_commit  <= 1'b0;
      hold_index   <= 8'd0;
      hold_di      <= 22'd0;
      hold_dq      <= 22'd0;
      hold_mid     <= 10'd0;
      hold_ni      <= 22'd0;
      hold_nq      <= 22'd0;
      hold_use     <= 1'b0;
      hold_slip    <= 1'b0;
      hold_split   <= 1'b0;
      symbol_index <= 8'd0;
    end else if (clear) begin
      pending <= 1'b0;
      if (srst) begin
        missed <= 1'b0;
      end
    end else begin
      // every symbol since lock has an index, the ones dropped or skipped too
      if (zk_vld && tracking) begin
        symbol_index <= index_next;
      end

      // a z_k in the cycle of a frequency load or phase add comes before the settle count starts
      if (zk_vld && tracking && settle_left == 8'd0 && !osc_change) begin
        if (pending) begin
          missed <= 1'b1;
        end
        pending     <= 1'b1;
        hold_i      <= zk_i;
        hold_q      <= zk_q;
        hold_commit <= zk_commit;
        hold_index  <= symbol_index;
        hold_di     <= zk_diff_i;
        hold_dq     <= zk_diff_q;
        hold_mid    <= drift_mid;
        hold_ni     <= zk_noise_i;
        hold_nq     <= zk_noise_q;
        hold_use    <= zk_split && !window_slip;
        hold_slip   <= window_slip;
        hold_split  <= zk_split;
      end

      if (take) begin
        pending <= 1'b0;
      end
      if (restart) begin
        symbol_index <= 8'd0;
      end
    end
  end

endmodule
