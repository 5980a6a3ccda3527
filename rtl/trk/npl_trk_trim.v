module npl_trk_trim (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        load_cmd,
    input  wire        hold,
    input  wire        auto_en,
    input  wire        frame_active,
    input  wire [ 7:0] trim_value,
    input  wire [ 7:0] trim_min,
    input  wire [ 7:0] trim_max,
    input  wire        delta_vld,
    input  wire [15:0] delta,
    output reg  [ 7:0] trim
);

  localparam [7:0] TRIM_RESET = 8'd128;

  reg load_pending;
  reg step_pending;
  reg signed [15:0] step_value;

  wire signed [10:0] stepped_raw = $signed({3'b000, trim}) + $signed(step_value[10:0]);
  wire step_big = (step_value[15:10] != {6{step_value[15]}});
  wire signed [10:0] stepped = step_big ? (step_value[15] ? -11'sd1 : 11'sd256) : stepped_raw;
  wire [7:0] target_raw = load_pending ? trim_value : (stepped < 0) ? 8'd0 : (stepped > 11'sd255) ? 8'd255 : stepped[7:0];
  wire [7:0] target = (target_raw < trim_min) ? trim_min : (target_raw > trim_max) ? trim_max : target_raw;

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
      if (delta_vld && auto_en) begin
        step_pending <= 1'b1;
        step_value   <= delta;
      end
      if (!frame_active && !hold && !load_cmd && !(delta_vld && auto_en) && (load_pending || step_pending)) begin
        trim         <= target;
        load_pending <= 1'b0;
        step_pending <= 1'b0;
      end
    end
  end

endmodule
