module npl_acq_ctl #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    cfg_frm,
    hif_code_tbl,
    trk_vld,
    trk_tap,
    sfd_mf_mode,
    sts_coef_vld,
    sts_coef,
    line_vld,
    line_mode,
    line_tap,
    line_period,
    line_spacing,
    line_k31,
    line_long,
    line_coef_new,
    line_coef_old,
    line_lane_old,
    coef_take,
    coef_underrun
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  input wire [NPL_CODE_MAX*NPL_TERN_W-1:0] hif_code_tbl;
  input wire trk_vld;
  input wire [NPL_TAP_W-1:0] trk_tap;
  input wire [NPL_MF_MODE_W-1:0] sfd_mf_mode;
  input wire sts_coef_vld;
  input wire [NPL_STS_PULSES_MAX-1:0] sts_coef;
  output reg line_vld;
  output reg [NPL_MF_MODE_W-1:0] line_mode;
  output reg [NPL_TAP_W-1:0] line_tap;
  output reg [NPL_TAP_W:0] line_period;
  output reg [1:0] line_spacing;
  output reg line_k31;
  output reg line_long;
  output reg [NPL_CODE_MAX*NPL_TERN_W-1:0] line_coef_new;
  output reg [NPL_CODE_MAX*NPL_TERN_W-1:0] line_coef_old;
  output reg [NPL_LANES-1:0] line_lane_old;
  output reg coef_take;
  output reg coef_underrun;

  localparam S = CIR_TAPS / 8;
  localparam [NPL_TAP_W:0] STS_PERIOD = CIR_TAPS[NPL_TAP_W:0];
  localparam [NPL_TAP_W:0] DATA_PERIOD = 8 * NPL_DATA_PULSES;
  localparam [NPL_TAP_W:0] LONG_MIN = 512;
  localparam [1:0] SPACING_8 = 2'd1;
  localparam [NPL_TAP_W:0] STS_LATE_MAX = 64;
  localparam [NPL_TAP_W:0] SHORT_PERIOD_END = 248;

  // frame format
  wire [NPL_FRM_K_W-1:0] code_len = cfg_frm[NPL_FRM_K_LSB+:NPL_FRM_K_W];
  wire [NPL_FRM_LLOG2_W-1:0] spacing_log2 = cfg_frm[NPL_FRM_LLOG2_LSB+:NPL_FRM_LLOG2_W];
  wire [NPL_FRM_NSTS_W-1:0] sts_symbols = cfg_frm[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W];
  wire k31 = ~code_len[NPL_FRM_K_W-1];
  wire [NPL_TAP_W:0] sym_len = {4'd0, code_len} << spacing_log2;
  wire [NPL_TAP_W:0] spacing_pre = {{NPL_TAP_W{1'b0}}, 1'b1} << spacing_log2;
  wire [1:0] spacing_sel = spacing_log2[1:0] - 2'd2;

  // After a change to a shorter period the tracker's first labels of a search can lie
  // past P, though right modulo P. K is 31 or 127, one less than a power of two, so the
  // symbol index folds into one add and one conditional subtraction.
  wire [7:0] index = trk_tap[NPL_TAP_W-1:2] >> (spacing_log2 - 3'd2);
  wire [5:0] fold_31 = {1'b0, index[4:0]} + {3'd0, index[7:5]};
  wire [4:0] rem_31 = (fold_31 >= 6'd31) ? fold_31[4:0] - 5'd31 : fold_31[4:0];
  wire [7:0] fold_127 = {1'b0, index[6:0]} + {7'd0, index[7]};
  wire [6:0] rem_127 = (fold_127 >= 8'd127) ? fold_127[6:0] - 7'd127 : fold_127[6:0];
  wire [NPL_TAP_W-1:0] rem_index = k31 ? {5'd0, rem_31} : {3'd0, rem_127};
  wire [NPL_TAP_W-1:0] spacing_mask = spacing_pre[NPL_TAP_W-1:0] - 1'b1;
  wire [NPL_TAP_W-1:0] grid_tap = (rem_index << spacing_log2) | (trk_tap & spacing_mask);

  // preamble label: (grid_tap - (K-1)L) mod P is grid_tap + L mod P
  wire [NPL_TAP_W:0] pre_sum = {1'b0, grid_tap} + spacing_pre;
  wire [NPL_TAP_W:0] pre_label = (pre_sum >= sym_len) ? pre_sum - sym_len : pre_sum;

  // position of lane 0 within the sts and data periods
  reg [NPL_MF_MODE_W-1:0] mode_d;
  reg [NPL_TAP_W:0] sts_pos;
  reg [NPL_TAP_W:0] data_pos;
  reg [NPL_FRM_NSTS_W:0] sts_count;
  reg [NPL_STS_PULSES_MAX-1:0] coef_cur;

  wire late_mode = (sfd_mf_mode == NPL_MF_STS) || (sfd_mf_mode == NPL_MF_DATA);
  wire sts_start = late_mode && (mode_d != NPL_MF_STS) && (mode_d != NPL_MF_DATA);
  // At P = 124 the match comes after the boundary that follows the SFD, so a position under 64 there
  // lies one symbol past the start of the STS.
  wire grid_edge = ({1'b0, grid_tap} + 11'd7 >= sym_len);
  wire grid_late = (sym_len < SHORT_PERIOD_END) && ({1'b0, grid_tap} < STS_LATE_MAX);
  wire [NPL_TAP_W:0] grid_pos = grid_edge ? {1'b0, grid_tap} + STS_PERIOD - sym_len : {1'b0, grid_tap};
  wire [NPL_TAP_W:0] sts_grid = grid_late ? grid_pos + sym_len : grid_pos;
  wire [NPL_TAP_W:0] sts_pos_now = sts_start ? sts_grid : sts_pos;
  wire [NPL_TAP_W:0] sts_pos_sum = sts_pos_now + 11'd8;
  wire [NPL_TAP_W:0] sts_pos_next = (sts_pos_sum >= STS_PERIOD) ? sts_pos_sum - STS_PERIOD : sts_pos_sum;
  wire sts_edge = (sts_pos_now == 0) || (sts_pos_sum > STS_PERIOD);
  wire [NPL_TAP_W:0] sts_edge_lane = (sts_pos_now == 0) ? 11'd0 : STS_PERIOD - sts_pos_now;
  wire data_start = late_mode && !sts_start && sts_edge && (sts_count == {1'b0, sts_symbols});
  wire [NPL_TAP_W:0] data_pos_now = data_start ? ((sts_edge_lane == 0) ? 11'd0 : DATA_PERIOD - sts_edge_lane) : data_pos;
  wire [NPL_TAP_W:0] data_pos_sum = data_pos_now + 11'd8;
  wire [NPL_TAP_W:0] data_pos_next = data_pos_sum & (DATA_PERIOD - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_d <= NPL_MF_OFF;
      sts_pos <= {(NPL_TAP_W + 1) {1'b0}};
      data_pos <= {(NPL_TAP_W + 1) {1'b0}};
      sts_count <= {(NPL_FRM_NSTS_W + 1) {1'b0}};
    end else if (srst) begin
      mode_d <= NPL_MF_OFF;
      sts_pos <= {(NPL_TAP_W + 1) {1'b0}};
      data_pos <= {(NPL_TAP_W + 1) {1'b0}};
      sts_count <= {(NPL_FRM_NSTS_W + 1) {1'b0}};
    end else if (trk_vld) begin
      mode_d   <= sfd_mf_mode;
      sts_pos  <= sts_pos_next;
      data_pos <= data_pos_next;
      if (sts_start) sts_count <= {(NPL_FRM_NSTS_W + 1) {1'b0}};
      else if (late_mode && sts_edge && sts_count != {(NPL_FRM_NSTS_W + 1) {1'b1}})
        sts_count <= sts_count + 1'b1;
    end
  end

  // valid cycles since the last grid boundary, for the bound checker
  reg [6:0] since_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_edge <= 7'd0;
    end else if (srst) begin
      since_edge <= 7'd0;
    end else if (trk_vld) begin
      if (grid_tap == 0 || grid_edge) since_edge <= 7'd0;
      else if (since_edge != 7'h7f) since_edge <= since_edge + 1'b1;
    end
  end

  // output labels and periods
  wire [NPL_TAP_W:0] sts_label = sts_pos_next;
  wire [NPL_TAP_W:0] data_label = data_pos_next;
  reg  [NPL_TAP_W:0] label;
  reg  [NPL_TAP_W:0] period;

  always @* begin
    case (sfd_mf_mode)
      NPL_MF_STS: begin
        label  = sts_label;
        period = STS_PERIOD;
      end
      NPL_MF_DATA: begin
        label  = data_label;
        period = DATA_PERIOD;
      end
      default: begin
        label  = pre_label;
        period = sym_len;
      end
    endcase
  end

  // Lanes before the STS symbol edge still belong to the old symbol, so they
  // keep the old coefficients for that one cycle. The label edge that follows the
  // last STS symbol starts windows in the gap, which take no coefficients, because
  // the SFD unit leaves STS mode only once those lags have come out.
  wire label_edge = (label == 0) || (label + 11'd8 > STS_PERIOD);
  wire [NPL_TAP_W:0] label_edge_lane = (label == 0) ? 11'd0 : STS_PERIOD - label;
  wire take = trk_vld && (sfd_mf_mode == NPL_MF_STS) && label_edge && (sts_count < {1'b0, sts_symbols});
  wire [NPL_STS_PULSES_MAX-1:0] coef_next = take ? sts_coef : coef_cur;
  reg [NPL_LANES-1:0] lane_old;
  integer j;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      lane_old[j] = take && (j < label_edge_lane);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_cur <= {NPL_STS_PULSES_MAX{1'b0}};
      coef_take <= 1'b0;
      coef_underrun <= 1'b0;
    end else if (srst) begin
      coef_cur <= {NPL_STS_PULSES_MAX{1'b0}};
      coef_take <= 1'b0;
      coef_underrun <= 1'b0;
    end else begin
      coef_cur <= coef_next;
      coef_take <= take;
      coef_underrun <= take && !sts_coef_vld;
    end
  end

  // coefficient vectors, newest sample first
  reg [NPL_CODE_MAX*NPL_TERN_W-1:0] coef_new;
  reg [NPL_CODE_MAX*NPL_TERN_W-1:0] coef_old;
  integer m;

  always @* begin
    for (m = 0; m < NPL_CODE_MAX; m = m + 1) begin
      coef_new[2*m+:2] = NPL_TERN_ZERO;
      coef_old[2*m+:2] = NPL_TERN_ZERO;
      case (sfd_mf_mode)
        NPL_MF_PRE: begin
          if (!k31) begin
            coef_new[2*m+:2] = hif_code_tbl[2*(NPL_CODE_MAX-1-m)+:2];
          end else if (m < 31) begin
            coef_new[2*m+:2] = hif_code_tbl[2*(30-m)+:2];
          end
          coef_old[2*m+:2] = coef_new[2*m+:2];
        end
        NPL_MF_STS: begin
          if (m < S) begin
            coef_new[2*m+:2] = coef_next[S-1-m] ? NPL_TERN_NEG : NPL_TERN_POS;
            coef_old[2*m+:2] = coef_cur[S-1-m] ? NPL_TERN_NEG : NPL_TERN_POS;
          end
        end
        NPL_MF_DATA: begin
          if (m < NPL_DATA_PULSES) begin
            coef_new[2*m+:2] = NPL_DATA_PATTERN[NPL_DATA_PULSES-1-m] ? NPL_TERN_NEG : NPL_TERN_POS;
            coef_old[2*m+:2] = coef_new[2*m+:2];
          end
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_vld  <= 1'b0;
      line_mode <= NPL_MF_OFF;
    end else if (srst) begin
      line_vld  <= 1'b0;
      line_mode <= NPL_MF_OFF;
    end else begin
      line_vld <= trk_vld && (sfd_mf_mode != NPL_MF_OFF);
      if (trk_vld) line_mode <= sfd_mf_mode;
    end
  end

  always @(posedge clk) begin
    if (trk_vld) begin
      line_tap <= label[NPL_TAP_W-1:0];
      line_period <= period;
      line_spacing <= (sfd_mf_mode == NPL_MF_PRE) ? spacing_sel : SPACING_8;
      line_k31 <= (sfd_mf_mode == NPL_MF_PRE) && k31;
      line_long <= (sfd_mf_mode == NPL_MF_PRE) && (sym_len >= LONG_MIN);
      line_coef_new <= coef_new;
      line_coef_old <= coef_old;
      line_lane_old <= lane_old;
    end
  end

endmodule
