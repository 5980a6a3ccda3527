module npl_fp_joint_scan #(
    parameter CIR_TAPS = 1016,
    parameter CW = 16,
    parameter SROW_W = 9
) (
    clk,
    rst_n,
    stop,
    clear,
    take,
    pw_row,
    pw_pow,
    cfg_noise_start,
    cfg_noise_log2,
    keep_peak_tap,
    sts_peak,
    sts_peak_tap,
    match_tap,
    floor_near_flat
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam POW_W = 2 * CW;
  localparam TAP_W = NPL_TAP_W;
  localparam ROW_W = TAP_W - 3;
  localparam STAP_W = TAP_W + 2;
  localparam SUM_W = POW_W + 7;

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire clear;
  input wire take;
  input wire signed [SROW_W-1:0] pw_row;
  input wire [LANES*POW_W-1:0] pw_pow;
  input wire [TAP_W-1:0] cfg_noise_start;
  input wire [3:0] cfg_noise_log2;
  input wire [TAP_W-1:0] keep_peak_tap;
  output reg [POW_W-1:0] sts_peak;
  output reg [TAP_W-1:0] sts_peak_tap;
  output reg [TAP_W-1:0] match_tap;
  output wire [LANES*POW_W-1:0] floor_near_flat;

  integer lane;

  // scan: STS peak, residue sums and the strongest STS tap near the preamble peak
  reg scan_vld;
  reg signed [SROW_W-1:0] scan_row;
  reg [POW_W-1:0] scan_max;
  reg [2:0] scan_lane;
  reg [POW_W-1:0] scan_pow[0:LANES-1];
  reg [LANES-1:0] scan_noise;
  reg [POW_W-1:0] best_pow;
  reg [2:0] best_lane;
  reg [STAP_W-1:0] scan_tap;
  reg [TAP_W:0] noise_dist;
  wire [TAP_W:0] noise_len = {{TAP_W{1'b0}}, 1'b1} << cfg_noise_log2;

  always @(*) begin
    best_pow  = pw_pow[0+:POW_W];
    best_lane = 3'd0;
    for (lane = 1; lane < LANES; lane = lane + 1) begin
      if (pw_pow[lane*POW_W+:POW_W] > best_pow) begin
        best_pow  = pw_pow[lane*POW_W+:POW_W];
        best_lane = lane[2:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_vld <= 1'b0;
    else scan_vld <= take;
  end

  reg [LANES-1:0] in_noise;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      scan_tap = {2'b00, pw_row[SROW_W-3:0], lane[2:0]};
      noise_dist = (scan_tap[TAP_W-1:0] >= cfg_noise_start) ? scan_tap[TAP_W:0] - {1'b0, cfg_noise_start} :
          scan_tap[TAP_W:0] + CIR_TAPS[TAP_W:0] - {1'b0, cfg_noise_start};
      in_noise[lane] = noise_dist < noise_len;
    end
  end

  always @(posedge clk) begin
    scan_row   <= pw_row;
    scan_max   <= best_pow;
    scan_lane  <= best_lane;
    scan_noise <= in_noise;
    for (lane = 0; lane < LANES; lane = lane + 1) scan_pow[lane] <= pw_pow[lane*POW_W+:POW_W];
  end

  reg [SUM_W-1:0] residue_sum[0:LANES-1];
  reg [POW_W-1:0] match_pow;
  reg match_seen;
  reg [STAP_W-1:0] near_tap;
  reg [STAP_W-1:0] peak_low;
  reg [POW_W-1:0] near_pow;
  reg [TAP_W-1:0] near_at;
  reg near_any;

  // strongest tap of the row within two taps of the preamble peak, the lowest on a tie
  always @(*) begin
    peak_low = {2'b00, keep_peak_tap} - 12'd2;
    near_pow = {POW_W{1'b0}};
    near_at  = {TAP_W{1'b0}};
    near_any = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      near_tap = {2'b00, scan_row[SROW_W-3:0], lane[2:0]};
      if ($signed(near_tap) >= $signed(peak_low) && near_tap <= {2'b00, keep_peak_tap} + 12'd2 &&
          (!near_any || scan_pow[lane] > near_pow)) begin
        near_pow = scan_pow[lane];
        near_at  = near_tap[TAP_W-1:0];
        near_any = 1'b1;
      end
    end
  end

  // floors of the residues, each the largest of its own mean and its neighbours'
  reg [POW_W-1:0] floor_mean[0:LANES-1];
  reg [2:0] mean_shift;

  reg [POW_W-1:0] floor_near[0:LANES-1];
  reg [SUM_W-1:0] mean_wide;

  always @(*) begin
    mean_shift = (cfg_noise_log2 > 4'd3) ? cfg_noise_log2[2:0] - 3'd3 : 3'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      mean_wide = residue_sum[lane] >> mean_shift;
      floor_mean[lane] = (|mean_wide[SUM_W-1:POW_W]) ? {POW_W{1'b1}} : mean_wide[POW_W-1:0];
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      floor_near[lane] = floor_mean[lane];
      if (floor_mean[(lane+LANES-1)%LANES] > floor_near[lane]) floor_near[lane] = floor_mean[(lane+LANES-1)%LANES];
      if (floor_mean[(lane+1)%LANES] > floor_near[lane]) floor_near[lane] = floor_mean[(lane+1)%LANES];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_peak     <= {POW_W{1'b0}};
      sts_peak_tap <= {TAP_W{1'b0}};
      match_pow    <= {POW_W{1'b0}};
      match_tap    <= {TAP_W{1'b0}};
      match_seen   <= 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) residue_sum[lane] <= {SUM_W{1'b0}};
    end else if (!stop) begin
      if (scan_vld) begin
      if (scan_max > sts_peak) begin
        sts_peak     <= scan_max;
        sts_peak_tap <= {scan_row[ROW_W-1:0], scan_lane};
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (scan_noise[lane]) residue_sum[lane] <= residue_sum[lane] + {{(SUM_W - POW_W) {1'b0}}, scan_pow[lane]};
      end
      if (near_any && (!match_seen || near_pow > match_pow)) begin
        match_pow  <= near_pow;
        match_tap  <= near_at;
        match_seen <= 1'b1;
      end
    end
      if (clear) begin
        sts_peak     <= {POW_W{1'b0}};
        sts_peak_tap <= {TAP_W{1'b0}};
        match_seen   <= 1'b0;
        match_pow    <= {POW_W{1'b0}};
        match_tap    <= keep_peak_tap;
        for (lane = 0; lane < LANES; lane = lane + 1) residue_sum[lane] <= {SUM_W{1'b0}};
      end
    end
  end

  genvar residue;
  generate
    for (residue = 0; residue < LANES; residue = residue + 1) begin : g_floor
      assign floor_near_flat[residue*POW_W+:POW_W] = floor_near[residue];
    end
  endgenerate

  // row bits above the bank are zero by construction
  wire unused_bits = &{1'b0, scan_row[SROW_W-1:SROW_W-2], scan_tap[STAP_W-1]};

endmodule
