module npl_sfd_window (
    clk,
    rst_n,
    srst,
    vld_s0,
    tap_s0,
    mode_s0,
    mf_i_s1,
    mf_q_s1,
    sym_len,
    trk_peak_tap,
    cfg_zk_win,
    z_i,
    z_q,
    dz_i,
    dz_q,
    z_done,
    noise_i,
    noise_q,
    noise_done,
    noise_hold_i,
    noise_hold_q
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sfd_regs.vh"

  localparam LANES = NPL_LANES;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire vld_s0;
  input wire [NPL_TAP_W-1:0] tap_s0;
  input wire [NPL_MF_MODE_W-1:0] mode_s0;
  input wire [LANES*NPL_MF_W-1:0] mf_i_s1;
  input wire [LANES*NPL_MF_W-1:0] mf_q_s1;
  input wire [NPL_TAP_W:0] sym_len;
  input wire [NPL_TAP_W-1:0] trk_peak_tap;
  input wire [NPL_SFD_ZK_WIN_W-1:0] cfg_zk_win;
  output reg signed [NPL_ZK_W-1:0] z_i;
  output reg signed [NPL_ZK_W-1:0] z_q;
  output reg signed [NPL_ZK_W-1:0] dz_i;
  output reg signed [NPL_ZK_W-1:0] dz_q;
  output reg z_done;
  output reg signed [NPL_ZK_W-1:0] noise_i;
  output reg signed [NPL_ZK_W-1:0] noise_q;
  output reg noise_done;
  output reg signed [NPL_ZK_W-1:0] noise_hold_i;
  output reg signed [NPL_ZK_W-1:0] noise_hold_q;

  wire [NPL_TAP_W:0] tap_ext = {1'b0, tap_s0};

  // peak window sum
  reg [LANES-1:0] in_win_next;
  reg [LANES-1:0] win_last_next;
  integer lane;
  reg [NPL_TAP_W:0] lane_tap;
  reg [NPL_TAP_W:0] win_end;

  // noise window of the same width half a symbol from the peak window
  reg [LANES-1:0] in_noise_next;
  reg [LANES-1:0] noise_last_next;
  reg [NPL_TAP_W:0] noise_start;
  reg [NPL_TAP_W:0] noise_end;

  // early and late halves of the peak window, the middle tap of an odd window in neither
  reg [LANES-1:0] in_early_next;
  reg [LANES-1:0] in_late_next;
  reg [NPL_TAP_W:0] half_low;
  reg [NPL_TAP_W:0] half_high;

  always @(*) begin
    win_end = {1'b0, trk_peak_tap} + {8'd0, cfg_zk_win};
    half_low = {1'b0, trk_peak_tap} + {9'd0, cfg_zk_win[NPL_SFD_ZK_WIN_W-1:1]};
    half_high = win_end - {9'd0, cfg_zk_win[NPL_SFD_ZK_WIN_W-1:1]};
    noise_start = {1'b0, trk_peak_tap} + {1'b0, sym_len[NPL_TAP_W:1]};
    if (noise_start >= sym_len) noise_start = noise_start - sym_len;
    noise_end = noise_start + {8'd0, cfg_zk_win};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_tap = tap_ext + lane[NPL_TAP_W:0];
      if (lane_tap >= sym_len) lane_tap = lane_tap - sym_len;
      in_win_next[lane] = vld_s0 && (mode_s0 == NPL_MF_PRE) && (lane_tap >= {1'b0, trk_peak_tap}) &&
          (lane_tap < win_end);
      win_last_next[lane] = in_win_next[lane] && (lane_tap + 1'b1 == win_end);
      in_early_next[lane] = in_win_next[lane] && (lane_tap < half_low);
      in_late_next[lane] = in_win_next[lane] && (lane_tap >= half_high);
      in_noise_next[lane] = vld_s0 && (mode_s0 == NPL_MF_PRE) && (lane_tap >= noise_start) && (lane_tap < noise_end);
      noise_last_next[lane] = in_noise_next[lane] && (lane_tap + 1'b1 == noise_end);
    end
  end

  // The lane masks are decided from the correlator tap a stage ahead, off the path into the sums.
  reg [LANES-1:0] in_win;
  reg [LANES-1:0] win_last;
  reg [LANES-1:0] in_noise;
  reg [LANES-1:0] noise_last;
  reg [LANES-1:0] in_early;
  reg [LANES-1:0] in_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_win     <= {LANES{1'b0}};
      win_last   <= {LANES{1'b0}};
      in_noise   <= {LANES{1'b0}};
      noise_last <= {LANES{1'b0}};
      in_early   <= {LANES{1'b0}};
      in_late    <= {LANES{1'b0}};
    end else begin
      in_win     <= in_win_next;
      win_last   <= win_last_next;
      in_noise   <= in_noise_next;
      noise_last <= noise_last_next;
      in_early   <= in_early_next;
      in_late    <= in_late_next;
    end
  end

  localparam PAIR_W = NPL_MF_W + 1;
  reg signed [PAIR_W-1:0] pair_i_s2[0:3];
  reg signed [PAIR_W-1:0] pair_q_s2[0:3];
  reg any_s2;
  reg last_s2;

  function signed [NPL_MF_W-1:0] lane_value;
    input [LANES*NPL_MF_W-1:0] bus;
    input [LANES-1:0] mask;
    input integer index;
    begin
      lane_value = mask[index] ? bus[index*NPL_MF_W+:NPL_MF_W] : {NPL_MF_W{1'b0}};
    end
  endfunction

  reg noise_any_s2;
  reg noise_last_s2;
  reg signed [NPL_ZK_W-1:0] noise_i_s2;
  reg signed [NPL_ZK_W-1:0] noise_q_s2;
  reg signed [NPL_ZK_W-1:0] noise_i_sum;
  reg signed [NPL_ZK_W-1:0] noise_q_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_s2        <= 1'b0;
      last_s2       <= 1'b0;
      noise_any_s2  <= 1'b0;
      noise_last_s2 <= 1'b0;
    end else begin
      any_s2        <= |in_win;
      last_s2       <= |win_last;
      noise_any_s2  <= |in_noise;
      noise_last_s2 <= |noise_last;
    end
  end

  function signed [NPL_ZK_W-1:0] lane_wide;
    input [LANES*NPL_MF_W-1:0] bus;
    input [LANES-1:0] mask;
    input integer index;
    reg [NPL_MF_W-1:0] value;
    begin
      value = mask[index] ? bus[index*NPL_MF_W+:NPL_MF_W] : {NPL_MF_W{1'b0}};
      lane_wide = {{(NPL_ZK_W - NPL_MF_W) {value[NPL_MF_W-1]}}, value};
    end
  endfunction

  always @(*) begin
    noise_i_sum = {NPL_ZK_W{1'b0}};
    noise_q_sum = {NPL_ZK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      noise_i_sum = noise_i_sum + lane_wide(mf_i_s1, in_noise, lane);
      noise_q_sum = noise_q_sum + lane_wide(mf_q_s1, in_noise, lane);
    end
  end

  always @(posedge clk) begin
    noise_i_s2 <= noise_i_sum;
    noise_q_s2 <= noise_q_sum;
  end

  reg signed [NPL_ZK_W-1:0] half_i_sum;
  reg signed [NPL_ZK_W-1:0] half_q_sum;
  reg signed [NPL_ZK_W-1:0] half_i_s2;
  reg signed [NPL_ZK_W-1:0] half_q_s2;

  always @(*) begin
    half_i_sum = {NPL_ZK_W{1'b0}};
    half_q_sum = {NPL_ZK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      half_i_sum = half_i_sum + lane_wide(mf_i_s1, in_late, lane) - lane_wide(mf_i_s1, in_early, lane);
      half_q_sum = half_q_sum + lane_wide(mf_q_s1, in_late, lane) - lane_wide(mf_q_s1, in_early, lane);
    end
  end

  always @(posedge clk) begin
    half_i_s2 <= half_i_sum;
    half_q_s2 <= half_q_sum;
  end

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      pair_i_s2[lane] <= lane_value(mf_i_s1, in_win, 2 * lane) + lane_value(mf_i_s1, in_win, 2 * lane + 1);
      pair_q_s2[lane] <= lane_value(mf_q_s1, in_win, 2 * lane) + lane_value(mf_q_s1, in_win, 2 * lane + 1);
    end
  end

  reg z_open;
  function signed [NPL_ZK_W-1:0] pair_ext;
    input signed [PAIR_W-1:0] value;
    begin
      pair_ext = {{(NPL_ZK_W - PAIR_W) {value[PAIR_W-1]}}, value};
    end
  endfunction

  wire signed [NPL_ZK_W-1:0] quad_i = pair_ext(
      pair_i_s2[0]
  ) + pair_ext(
      pair_i_s2[1]
  ) + pair_ext(
      pair_i_s2[2]
  ) + pair_ext(
      pair_i_s2[3]
  );
  wire signed [NPL_ZK_W-1:0] quad_q = pair_ext(
      pair_q_s2[0]
  ) + pair_ext(
      pair_q_s2[1]
  ) + pair_ext(
      pair_q_s2[2]
  ) + pair_ext(
      pair_q_s2[3]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_i    <= {NPL_ZK_W{1'b0}};
      z_q    <= {NPL_ZK_W{1'b0}};
      dz_i   <= {NPL_ZK_W{1'b0}};
      dz_q   <= {NPL_ZK_W{1'b0}};
      z_open <= 1'b0;
      z_done <= 1'b0;
    end else if (srst) begin
      z_open <= 1'b0;
      z_done <= 1'b0;
    end else begin
      z_done <= any_s2 && last_s2;
      if (any_s2) begin
        z_i    <= (z_open ? z_i : {NPL_ZK_W{1'b0}}) + quad_i;
        z_q    <= (z_open ? z_q : {NPL_ZK_W{1'b0}}) + quad_q;
        dz_i   <= (z_open ? dz_i : {NPL_ZK_W{1'b0}}) + half_i_s2;
        dz_q   <= (z_open ? dz_q : {NPL_ZK_W{1'b0}}) + half_q_s2;
        z_open <= !last_s2;
      end
    end
  end

  reg noise_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_i    <= {NPL_ZK_W{1'b0}};
      noise_q    <= {NPL_ZK_W{1'b0}};
      noise_open <= 1'b0;
      noise_hold_i <= {NPL_ZK_W{1'b0}};
      noise_hold_q <= {NPL_ZK_W{1'b0}};
      noise_done <= 1'b0;
    end else if (srst) begin
      noise_open <= 1'b0;
      noise_done <= 1'b0;
    end else begin
      noise_done <= noise_any_s2 && noise_last_s2;
      if (noise_done) begin
        noise_hold_i <= noise_i;
        noise_hold_q <= noise_q;
      end
      if (noise_any_s2) begin
        noise_i    <= (noise_open ? noise_i : {NPL_ZK_W{1'b0}}) + noise_i_s2;
        noise_q    <= (noise_open ? noise_q : {NPL_ZK_W{1'b0}}) + noise_q_s2;
        noise_open <= !noise_last_s2;
      end
    end
  end

endmodule
