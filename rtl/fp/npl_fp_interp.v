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

  localparam R_W = 14;
  localparam PROD_W = CW + R_W;
  localparam SUM_W = PROD_W + 3;
  localparam RED_SHIFT = 14;
  localparam RED_W = SUM_W - RED_SHIFT;
  localparam E_W = 2 * RED_W + 1;

  localparam [1:0] TAG_CENTER = 2'd0;
  localparam [1:0] TAG_HIGH = 2'd2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_HIGH = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_ISSUE = 2'd3;

  reg [1:0] state;
  reg [2:0] step;
  reg signed [6:0] center;
  reg [E_W-1:0] e_center;
  reg [E_W-1:0] e_low;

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

  wire signed [6:0] low = clip_phi({center[6], center[6], center} - {3'd0, step_size});
  wire signed [6:0] high = clip_phi({center[6], center[6], center} + {3'd0, step_size});

  // evaluation engines, A for the centre and the high side, B for the low side
  reg issue_a;
  reg issue_b;
  reg [1:0] tag_a;
  reg signed [6:0] phi_a;

  always @(*) begin
    issue_a = 1'b0;
    issue_b = 1'b0;
    tag_a   = TAG_HIGH;
    phi_a   = high;
    case (state)
      ST_IDLE: begin
        issue_a = go;
        issue_b = go;
        tag_a   = TAG_CENTER;
        phi_a   = 7'sd0;
      end
      ST_HIGH, ST_ISSUE: begin
        issue_a = 1'b1;
        issue_b = state == ST_ISSUE;
      end
      default: ;
    endcase
  end

  wire go_low = state == ST_IDLE;
  wire signed [6:0] phi_b = go_low ? -7'sd32 : low;

  wire [E_W-1:0] energy_a;
  wire [E_W-1:0] energy_b;
  reg [2:0] vld_a;
  reg [2:0] vld_b;
  reg [5:0] tags_a;

  npl_fp_energy #(
      .CW(CW)
  ) u_engine_a (
      .clk   (clk),
      .phi   (phi_a),
      .h_i   (h_i),
      .h_q   (h_q),
      .energy(energy_a)
  );

  npl_fp_energy #(
      .CW(CW)
  ) u_engine_b (
      .clk   (clk),
      .phi   (phi_b),
      .h_i   (h_i),
      .h_q   (h_q),
      .energy(energy_b)
  );

  wire ret_a = vld_a[2];
  wire ret_b = vld_b[2];
  wire [1:0] ret_tag_a = tags_a[5:4];

  // halving search, lowest phase on a tie, decided when the high side returns
  wire [E_W-1:0] low_now = ret_b ? energy_b : e_low;
  wire [E_W-1:0] center_now = (ret_a && ret_tag_a == TAG_CENTER) ? energy_a : e_center;
  wire decide = ret_a && ret_tag_a == TAG_HIGH;
  wire pick_low = (low_now >= center_now) && (low_now >= energy_a);
  wire pick_center = !pick_low && (center_now >= energy_a);
  wire signed [6:0] best = pick_low ? low : pick_center ? center : high;
  wire [E_W-1:0] best_energy = pick_low ? low_now : pick_center ? center_now : energy_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= ST_IDLE;
      step     <= 3'd0;
      center   <= 7'sd0;
      e_center <= {E_W{1'b0}};
      e_low    <= {E_W{1'b0}};
      vld_a    <= 3'd0;
      vld_b    <= 3'd0;
      tags_a   <= 6'd0;
      done     <= 1'b0;
      phi      <= 7'd0;
    end else if (srst) begin
      state <= ST_IDLE;
      vld_a <= 3'd0;
      vld_b <= 3'd0;
      done  <= 1'b0;
    end else begin
      done   <= 1'b0;
      vld_a  <= {vld_a[1:0], issue_a};
      vld_b  <= {vld_b[1:0], issue_b};
      tags_a <= {tags_a[3:0], tag_a};
      if (ret_a && ret_tag_a == TAG_CENTER) e_center <= energy_a;
      if (ret_b) e_low <= energy_b;
      case (state)
        ST_IDLE: begin
          if (go) begin
            center <= 7'sd0;
            step   <= 3'd0;
            state  <= ST_HIGH;
          end
        end
        ST_HIGH:  state <= ST_WAIT;
        ST_ISSUE: state <= ST_WAIT;
        default: begin
          if (decide) begin
            center   <= best;
            e_center <= best_energy;
            if (step == 3'd6) begin
              state <= ST_IDLE;
              done  <= 1'b1;
              phi   <= best;
            end else begin
              step  <= step + 1'b1;
              state <= ST_ISSUE;
            end
          end
        end
      endcase
    end
  end

endmodule
