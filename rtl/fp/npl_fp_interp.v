module npl_fp_interp #(
    parameter CW = 16
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            srst,
    input  wire            go,
    input  wire [5*CW-1:0] h_i,
    input  wire [5*CW-1:0] h_q,
    output reg             done,
    output reg  [     6:0] phi
);

  localparam R_W = 10;
  localparam PROD_W = CW + R_W;
  localparam SUM_W = PROD_W + 3;
  localparam RED_SHIFT = 10;
  localparam RED_W = SUM_W - RED_SHIFT;
  localparam E_W = 2 * RED_W + 1;
  localparam LAT = 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CENTER = 3'd1;
  localparam [2:0] ST_LOW = 3'd2;
  localparam [2:0] ST_HIGH = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;

  reg [2:0] state;
  reg [2:0] step;
  reg signed [6:0] center;
  reg signed [6:0] low;
  reg signed [6:0] high;
  reg [E_W-1:0] e_center;
  reg [E_W-1:0] e_low;
  reg [LAT-1:0] pend;
  reg [2*LAT-1:0] pend_tag;

  wire [5:0] step_size = (step == 3'd0) ? 6'd32 : (step == 3'd1) ? 6'd16 : (step == 3'd2) ? 6'd8 :
                         (step == 3'd3) ? 6'd4 : (step == 3'd4) ? 6'd2 : 6'd1;

  function signed [6:0] clip_phi;
    input signed [8:0] value;
    begin
      if (value > 9'sd63) clip_phi = 7'sd63;
      else if (value < -9'sd64) clip_phi = -7'sd64;
      else clip_phi = value[6:0];
    end
  endfunction

  // candidate issue
  reg issue;
  reg [1:0] issue_tag;
  reg signed [6:0] issue_phi;

  always @(*) begin
    issue     = 1'b0;
    issue_tag = 2'd0;
    issue_phi = center;
    case (state)
      ST_CENTER: begin
        issue = 1'b1;
      end
      ST_LOW: begin
        issue     = 1'b1;
        issue_tag = 2'd1;
        issue_phi = low;
      end
      ST_HIGH: begin
        issue     = 1'b1;
        issue_tag = 2'd2;
        issue_phi = high;
      end
      default: ;
    endcase
  end

  // table lookups and products
  wire [R_W-1:0] ref_value[0:4];
  reg signed [PROD_W-1:0] prod_i_e1[0:4];
  reg signed [PROD_W-1:0] prod_q_e1[0:4];
  genvar tap_g;
  generate
    for (tap_g = 0; tap_g < 5; tap_g = tap_g + 1) begin : g_tap
      wire [9:0] index = 10'd64 + tap_g * 128 - {{3{issue_phi[6]}}, issue_phi};
      npl_fp_pulse u_pulse (
          .index(index),
          .value(ref_value[tap_g])
      );
      always @(posedge clk) begin
        prod_i_e1[tap_g] <= $signed(h_i[tap_g*CW+:CW]) * $signed(ref_value[tap_g]);
        prod_q_e1[tap_g] <= $signed(h_q[tap_g*CW+:CW]) * $signed(ref_value[tap_g]);
      end
    end
  endgenerate

  // sums, reduced
  reg signed [RED_W-1:0] sum_i_e2;
  reg signed [RED_W-1:0] sum_q_e2;
  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  wire signed [SUM_W-1:0] sum_i = widen(
      prod_i_e1[0]
  ) + widen(
      prod_i_e1[1]
  ) + widen(
      prod_i_e1[2]
  ) + widen(
      prod_i_e1[3]
  ) + widen(
      prod_i_e1[4]
  );
  wire signed [SUM_W-1:0] sum_q = widen(
      prod_q_e1[0]
  ) + widen(
      prod_q_e1[1]
  ) + widen(
      prod_q_e1[2]
  ) + widen(
      prod_q_e1[3]
  ) + widen(
      prod_q_e1[4]
  );

  always @(posedge clk) begin
    sum_i_e2 <= sum_i[SUM_W-1:RED_SHIFT];
    sum_q_e2 <= sum_q[SUM_W-1:RED_SHIFT];
  end

  wire unused_low = &{1'b0, sum_i[RED_SHIFT-1:0], sum_q[RED_SHIFT-1:0]};

  // squares
  reg [2*RED_W-1:0] sq_i_e3;
  reg [2*RED_W-1:0] sq_q_e3;

  always @(posedge clk) begin
    sq_i_e3 <= sum_i_e2 * sum_i_e2;
    sq_q_e3 <= sum_q_e2 * sum_q_e2;
  end

  reg [E_W-1:0] energy_e4;
  always @(posedge clk) energy_e4 <= sq_i_e3 + sq_q_e3;

  wire ret = pend[LAT-1];
  wire [1:0] ret_tag = pend_tag[2*LAT-1-:2];

  // halving search, lowest phase on a tie; the high candidate returns last, so its energy is
  // taken from the pipeline directly
  wire pick_low_now = (e_low >= e_center) && (e_low >= energy_e4);
  wire pick_center_now = !pick_low_now && (e_center >= energy_e4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= ST_IDLE;
      step     <= 3'd0;
      center   <= 7'sd0;
      e_center <= {E_W{1'b0}};
      e_low    <= {E_W{1'b0}};
      pend     <= {LAT{1'b0}};
      pend_tag <= {2 * LAT{1'b0}};
      done     <= 1'b0;
      phi      <= 7'd0;
    end else if (srst) begin
      state <= ST_IDLE;
      pend  <= {LAT{1'b0}};
      done  <= 1'b0;
    end else begin
      done     <= 1'b0;
      pend     <= {pend[LAT-2:0], issue};
      pend_tag <= {pend_tag[2*LAT-3:0], issue_tag};
      if (ret) begin
        if (ret_tag == 2'd0) e_center <= energy_e4;
        if (ret_tag == 2'd1) e_low <= energy_e4;
      end
      case (state)
        ST_IDLE: begin
          if (go) begin
            center <= 7'sd0;
            step   <= 3'd0;
            state  <= ST_CENTER;
          end
        end
        ST_CENTER: state <= ST_LOW;
        ST_LOW: state <= ST_HIGH;
        ST_HIGH: state <= ST_WAIT;
        default: begin
          if (ret && ret_tag == 2'd2) begin
            if (pick_low_now) begin
              center   <= low;
              e_center <= e_low;
            end else if (!pick_center_now) begin
              center   <= high;
              e_center <= energy_e4;
            end
            if (step == 3'd6) begin
              state <= ST_IDLE;
              done  <= 1'b1;
              phi   <= pick_low_now ? low : pick_center_now ? center : high;
            end else begin
              step  <= step + 1'b1;
              state <= ST_LOW;
            end
          end
        end
      endcase
    end
  end

  always @(*) begin
    low  = clip_phi({center[6], center[6], center} - {3'd0, step_size});
    high = clip_phi({center[6], center[6], center} + {3'd0, step_size});
  end

endmodule
