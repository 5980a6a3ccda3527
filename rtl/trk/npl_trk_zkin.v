module npl_trk_zkin (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        clear,
    input  wire        tracking,
    input  wire        accumulating,
    input  wire        restart,
    input  wire        take,
    input  wire        osc_change,
    input  wire        step_load,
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
    output reg  [ 7:0] zk_age,
    output reg         atan_go,
    output reg  [21:0] atan_i,
    output reg  [21:0] atan_q,
    input  wire        atan_done,
    input  wire [15:0] atan_angle,
    input  wire        angle_take,
    output wire        angle_vld,
    output wire [15:0] angle_value,
    output wire [ 7:0] angle_index,
    output wire [ 7:0] angle_age,
    output wire        backlog,
    output wire [ 7:0] backlog_index
);

  // A z_k whose window began before an oscillator change mixes two frequencies. Every z_k that arrives
  // within one symbol and the correlator and peak-window latency of a change is dropped, whatever the
  // phase of the change within the symbol, and in the lock phase ZK_SKIP counts the ones after that.
  localparam [7:0] ZK_SETTLE = 8'd12;
  reg  [7:0] settle_left;

  // In accumulation the committed z_k wait here for the arctangent, which has no other user then, and
  // their angles wait for the sequencer, so that a step's solve holds up only the additions.
  localparam ZQ_DEPTH = 2;
  localparam AQ_DEPTH = 8;

  reg  [ 8:0] now;
  reg  [21:0] zq_i     [0:ZQ_DEPTH-1];
  reg  [21:0] zq_q     [0:ZQ_DEPTH-1];
  reg  [ 7:0] zq_index [0:ZQ_DEPTH-1];
  reg  [ 8:0] zq_stamp [0:ZQ_DEPTH-1];
  reg  [ 1:0] zq_count;
  reg         flight;
  reg  [ 7:0] flight_index;
  reg  [ 8:0] flight_stamp;
  reg  [15:0] aq_angle [0:AQ_DEPTH-1];
  reg  [ 7:0] aq_index [0:AQ_DEPTH-1];
  reg  [ 8:0] aq_stamp [0:AQ_DEPTH-1];
  reg  [ 3:0] aq_count;
  integer     k;

  wire        zq_push = zk_vld && accumulating && zk_commit && settle_left == 8'd0 && !(osc_change && !step_load);
  wire        aq_push = flight && atan_done;
  wire        aq_pop = angle_take && aq_count != 4'd0;
  wire [ 4:0] aq_next = {1'b0, aq_count} + {4'd0, aq_push} - {4'd0, aq_pop};
  wire        zq_start = accumulating && zq_count != 2'd0 && (!flight || aq_push) && aq_next < AQ_DEPTH;
  wire        zq_keep = zq_push && (zq_count != ZQ_DEPTH || zq_start);
  wire        zq_slot = zq_count[1] || (zq_count[0] && !zq_start);
  wire [ 2:0] aq_slot = aq_count[2:0] - {2'd0, aq_pop};
  wire [ 8:0] age_wide = now - aq_stamp[0] - 9'd1;

  assign angle_vld     = aq_count != 4'd0;
  assign angle_value   = aq_angle[0];
  assign angle_index   = aq_index[0];
  assign angle_age     = age_wide[8] ? 8'hFF : age_wide[7:0];
  assign backlog       = angle_vld || flight || zq_count != 2'd0;
  assign backlog_index = angle_vld ? aq_index[0] : flight ? flight_index : zq_index[0];

  wire [7:0] index_next = (symbol_index == 8'hFF) ? symbol_index : symbol_index + 8'd1;

  // a step's load moves the z_k around it onto the new line instead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_left <= 8'd0;
    end else if (osc_change && !step_load) begin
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

  // in the lock phase a z_k waits here while the sequencer is busy, and the one after it is counted as missed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= 1'b0;
      missed       <= 1'b0;
      hold_i       <= 22'd0;
      hold_q       <= 22'd0;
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
      if (zk_vld && tracking && !accumulating && settle_left == 8'd0 && !osc_change) begin
        if (pending) begin
          missed <= 1'b1;
        end
        pending     <= 1'b1;
        hold_i      <= zk_i;
        hold_q      <= zk_q;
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

      if (take || accumulating) begin
        pending <= 1'b0;
      end
      if (zq_push && !zq_keep) begin
        missed <= 1'b1;
      end
      if (restart) begin
        symbol_index <= 8'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 9'd0;
    end else begin
      now <= now + 9'd1;
    end
  end

  // An angle that completes after a clear is not taken, because the flight flag is gone with the queues.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_count     <= 2'd0;
      aq_count     <= 4'd0;
      flight       <= 1'b0;
      flight_index <= 8'd0;
      flight_stamp <= 9'd0;
      atan_go      <= 1'b0;
      atan_i       <= 22'd0;
      atan_q       <= 22'd0;
      for (k = 0; k < ZQ_DEPTH; k = k + 1) begin
        zq_i[k]     <= 22'd0;
        zq_q[k]     <= 22'd0;
        zq_index[k] <= 8'd0;
        zq_stamp[k] <= 9'd0;
      end
      for (k = 0; k < AQ_DEPTH; k = k + 1) begin
        aq_angle[k] <= 16'd0;
        aq_index[k] <= 8'd0;
        aq_stamp[k] <= 9'd0;
      end
    end else if (clear || !accumulating) begin
      zq_count <= 2'd0;
      aq_count <= 4'd0;
      flight   <= 1'b0;
      atan_go  <= 1'b0;
    end else begin
      atan_go <= zq_start;

      // z_k queue, shifted on every start
      if (zq_start) begin
        atan_i       <= zq_i[0];
        atan_q       <= zq_q[0];
        flight_index <= zq_index[0];
        flight_stamp <= zq_stamp[0];
        zq_i[0]      <= zq_i[1];
        zq_q[0]      <= zq_q[1];
        zq_index[0]  <= zq_index[1];
        zq_stamp[0]  <= zq_stamp[1];
      end
      if (zq_keep) begin
        zq_i[zq_slot]     <= zk_i;
        zq_q[zq_slot]     <= zk_q;
        zq_index[zq_slot] <= symbol_index;
        zq_stamp[zq_slot] <= now;
      end
      zq_count <= zq_count - {1'b0, zq_start} + {1'b0, zq_keep};

      if (zq_start) begin
        flight <= 1'b1;
      end else if (aq_push) begin
        flight <= 1'b0;
      end

      // angle queue, shifted on every take
      if (aq_pop) begin
        for (k = 0; k < AQ_DEPTH - 1; k = k + 1) begin
          aq_angle[k] <= aq_angle[k+1];
          aq_index[k] <= aq_index[k+1];
          aq_stamp[k] <= aq_stamp[k+1];
        end
      end
      if (aq_push) begin
        aq_angle[aq_slot] <= atan_angle;
        aq_index[aq_slot] <= flight_index;
        aq_stamp[aq_slot] <= flight_stamp;
      end
      aq_count <= aq_count - {3'd0, aq_pop} + {3'd0, aq_push};
    end
  end

endmodule
