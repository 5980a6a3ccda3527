module npl_pay_sts (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        sts_mode,
    input  wire        sum_vld,
    input  wire [23:0] sum_re,
    input  wire [23:0] sum_im,
    output reg         taken,
    output reg  [23:0] start
);

  localparam PHASE_W = 24;
  localparam ANGLE_W = 16;
  localparam IN_W = 24;
  localparam KP_SHIFT = 2;
  localparam KI_SHIFT = 6;
  localparam HISTORY = 16;
  localparam MIN_SYMBOLS = 8;
  localparam signed [PHASE_W-1:0] CLIP_HI = (1 << (PHASE_W - 3)) - 1;
  localparam signed [PHASE_W-1:0] CLIP_LO = -((1 << (PHASE_W - 3)) - 1);

  // angle of the sum
  reg                      atan_start_q;
  reg         [  IN_W-1:0] atan_re_q;
  reg         [  IN_W-1:0] atan_im_q;
  wire                     atan_done;
  wire        [ANGLE_W-1:0] atan_angle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atan_start_q <= 1'b0;
      atan_re_q    <= {IN_W{1'b0}};
      atan_im_q    <= {IN_W{1'b0}};
    end else begin
      atan_start_q <= sum_vld && !clear;
      if (sum_vld) begin
        atan_re_q <= sum_re;
        atan_im_q <= sum_im;
      end
    end
  end

  npl_trk_atan #(
      .IN_W (IN_W),
      .ANG_W(ANGLE_W)
  ) u_atan (
      .clk  (clk),
      .rst_n(rst_n),
      .srst (clear),
      .start(atan_start_q),
      .in_re(atan_re_q),
      .in_im(atan_im_q),
      .done (atan_done),
      .angle(atan_angle)
  );

  // second-order filter of the angles, theta in turns and omega in turns an STS symbol
  reg         [ PHASE_W-1:0] theta_q;
  reg  signed [ PHASE_W-1:0] omega_q;
  reg         [ PHASE_W-1:0] predicted_q;
  reg                        error_vld_q;
  reg  signed [ PHASE_W-1:0] error_q;
  reg         [ HISTORY-1:0] history_q;
  reg         [         4:0] recent_q;
  reg         [         4:0] symbols_q;
  reg  signed [ PHASE_W-1:0] ahead_q;

  wire signed [ PHASE_W-1:0] error_raw = {atan_angle, {(PHASE_W - ANGLE_W) {1'b0}}} - predicted_q;
  wire                       miss = (error_q > CLIP_HI) || (error_q < CLIP_LO);
  wire signed [ PHASE_W-1:0] error_clip = (error_q > CLIP_HI) ? CLIP_HI : (error_q < CLIP_LO) ? CLIP_LO : error_q;
  // the steps are formed apart so that the shifts stay arithmetic beside the unsigned phase
  wire signed [ PHASE_W-1:0] theta_step = error_clip >>> KP_SHIFT;
  wire signed [ PHASE_W-1:0] omega_step = error_clip >>> KI_SHIFT;
  wire        [         4:0] recent_next = recent_q + {4'd0, miss} - {4'd0, history_q[HISTORY-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_q     <= {PHASE_W{1'b0}};
      omega_q     <= {PHASE_W{1'b0}};
      predicted_q <= {PHASE_W{1'b0}};
      error_vld_q <= 1'b0;
      error_q     <= {PHASE_W{1'b0}};
      history_q   <= {HISTORY{1'b0}};
      recent_q    <= 5'd0;
      symbols_q   <= 5'd0;
      ahead_q     <= {PHASE_W{1'b0}};
      taken       <= 1'b0;
      start       <= {PHASE_W{1'b0}};
    end else if (clear) begin
      theta_q     <= {PHASE_W{1'b0}};
      omega_q     <= {PHASE_W{1'b0}};
      predicted_q <= {PHASE_W{1'b0}};
      error_vld_q <= 1'b0;
      history_q   <= {HISTORY{1'b0}};
      recent_q    <= 5'd0;
      symbols_q   <= 5'd0;
      ahead_q     <= {PHASE_W{1'b0}};
      taken       <= 1'b0;
      start       <= {PHASE_W{1'b0}};
    end else begin
      predicted_q <= theta_q + omega_q;
      error_vld_q <= atan_done && sts_mode;
      if (atan_done) error_q <= error_raw;
      if (error_vld_q) begin
        theta_q   <= predicted_q + theta_step;
        omega_q   <= omega_q + omega_step;
        history_q <= {history_q[HISTORY-2:0], miss};
        recent_q  <= recent_next;
        if (symbols_q != HISTORY[4:0]) symbols_q <= symbols_q + 1'b1;
      end

      // at most 3 misses in 16 of the last symbols, and at least 8 of them
      ahead_q <= (omega_q <<< 1) + (omega_q >>> 1);
      start   <= theta_q + ahead_q;
      taken   <= (symbols_q >= MIN_SYMBOLS[4:0]) && ({recent_q, 4'd0} <= {2'd0, symbols_q, 1'b0} + {3'd0, symbols_q});
    end
  end

endmodule
