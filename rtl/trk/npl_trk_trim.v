module npl_trk_trim (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        load_cmd,
    input  wire        hold,
    input  wire        auto_en,
    input  wire        frame_active,
    input  wire        searching,
    input  wire [ 7:0] trim_value,
    input  wire [ 7:0] trim_min,
    input  wire [ 7:0] trim_max,
    input  wire [ 7:0] trim_step,
    input  wire        delta_vld,
    input  wire [15:0] delta,
    input  wire        take,
    output reg  [ 7:0] trim
);

  localparam [7:0] TRIM_RESET = 8'd128;

  reg load_pending;
  reg step_pending;
  reg signed [15:0] step_value;
  reg candidate_vld;
  reg signed [15:0] candidate;

  // the step of one frame is limited to TRIM_STEP codes either way
  wire signed [15:0] step_limit = {8'd0, trim_step};
  wire signed [15:0] limited = (candidate > step_limit) ? step_limit : (candidate < -step_limit) ? -step_limit : candidate;
  wire take_now = take && candidate_vld;

  wire signed [10:0] stepped_raw = $signed({3'b000, trim}) + $signed(step_value[10:0]);
  wire step_big = (step_value[15:10] != {6{step_value[15]}});
  wire signed [10:0] stepped = step_big ? (step_value[15] ? -11'sd1 : 11'sd256) : stepped_raw;
  wire [7:0] target_raw = load_pending ? trim_value : (stepped < 0) ? 8'd0 : (stepped > 11'sd255) ? 8'd255 : stepped[7:0];
  wire [7:0] target = (target_raw < trim_min) ? trim_min : (target_raw > trim_max) ? trim_max : target_raw;

  // An estimate waits for the round controller's verdict on its frame and is dropped when the next
  // receive starts, so that a strobe never applies the estimate of another frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_vld <= 1'b0;
      candidate     <= 16'sd0;
    end else if (srst || searching) begin
      candidate_vld <= 1'b0;
    end else if (delta_vld && auto_en) begin
      candidate_vld <= 1'b1;
      candidate     <= delta;
    end else if (take_now) begin
      candidate_vld <= 1'b0;
    end
  end

  // a change waits for the end of the frame being received and of every exchange
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending <= 1'b0;
      step_pending <= 1'b0;
      step_value   <= 16'd0;
      trim         <= TRIM_RESET;
    end else if (srst) begin
      load_pending <= 1'b0;
      step_pending <= 1'b0;
      step_value   <= 16'd0;
    end else begin
      if (load_cmd) begin
        load_pending <= 1'b1;
      end
      if (take_now) begin
        step_pending <= 1'b1;
        step_value   <= limited;
      end
      if (!frame_active && !hold && !load_cmd && !take_now && (load_pending || step_pending)) begin
        trim         <= target;
        load_pending <= 1'b0;
        step_pending <= 1'b0;
      end
    end
  end

endmodule
