module npl_trk (
    clk,
    rst_n,
    srst,
    cfg,
    cfg_frm,
    hif_cmd,
    rrc_trim_hold,
    rrc_trim_take,
    fe_vld,
    fe_i,
    fe_q,
    sfd_phase,
    acq_det,
    acq_det_strong,
    acq_det_tap,
    acq_det_bin,
    acq_det_diff_i,
    acq_det_diff_q,
    acq_det_qsum_i,
    acq_det_qsum_q,
    sfd_zk_vld,
    sfd_zk_i,
    sfd_zk_q,
    sfd_zk_commit,
    sfd_zk_diff_i,
    sfd_zk_diff_q,
    sfd_zk_noise_i,
    sfd_zk_noise_q,
    sfd_zk_split,
    sfd_sfd_det,
    trk_vld,
    trk_i,
    trk_q,
    trk_tap,
    trk_slip,
    trk_slip_dir,
    trk_drift_rate,
    trk_fill,
    trk_peak_tap,
    trk_lock,
    trk_ppm_vld,
    trk_ppm,
    trk_ppm_full,
    trk_ppm_src,
    trk_trim,
    trk_stat
);

  parameter CIR_TAPS = 1016;

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_trk_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  input wire [NPL_CMD_W-1:0] hif_cmd;
  input wire rrc_trim_hold;
  input wire rrc_trim_take;
  input wire fe_vld;
  input wire [NPL_LANES*NPL_FE_W-1:0] fe_i;
  input wire [NPL_LANES*NPL_FE_W-1:0] fe_q;
  input wire [NPL_PH_W-1:0] sfd_phase;
  input wire acq_det;
  input wire acq_det_strong;
  input wire [NPL_TAP_W-1:0] acq_det_tap;
  input wire [NPL_BIN_W-1:0] acq_det_bin;
  input wire [NPL_D_W-1:0] acq_det_diff_i;
  input wire [NPL_D_W-1:0] acq_det_diff_q;
  input wire [4*NPL_MF_W-1:0] acq_det_qsum_i;
  input wire [4*NPL_MF_W-1:0] acq_det_qsum_q;
  input wire sfd_zk_vld;
  input wire [NPL_ZK_W-1:0] sfd_zk_i;
  input wire [NPL_ZK_W-1:0] sfd_zk_q;
  input wire sfd_zk_commit;
  input wire [NPL_ZK_W-1:0] sfd_zk_diff_i;
  input wire [NPL_ZK_W-1:0] sfd_zk_diff_q;
  input wire [NPL_ZK_W-1:0] sfd_zk_noise_i;
  input wire [NPL_ZK_W-1:0] sfd_zk_noise_q;
  input wire sfd_zk_split;
  input wire sfd_sfd_det;
  output wire trk_vld;
  output wire [NPL_LANES*NPL_TRK_W-1:0] trk_i;
  output wire [NPL_LANES*NPL_TRK_W-1:0] trk_q;
  output wire [NPL_TAP_W-1:0] trk_tap;
  output wire trk_slip;
  output wire trk_slip_dir;
  output wire [41:0] trk_drift_rate;
  output wire [6:0] trk_fill;
  output reg [NPL_TAP_W-1:0] trk_peak_tap;
  output wire trk_lock;
  output wire trk_ppm_vld;
  output wire [NPL_PPM_W-1:0] trk_ppm;
  output wire trk_ppm_full;
  output wire [NPL_PPM_SRC_W-1:0] trk_ppm_src;
  output wire [NPL_TRIM_W-1:0] trk_trim;
  output wire [NPL_STS_BITS-1:0] trk_stat;

  localparam FREQ_W = 24;
  localparam DRIFT_W = 42;
  localparam BUFFER_DEPTH = 64;
  localparam [NPL_TAP_W-1:0] PEAK_TAP_MAX = 10'd64;
  // shortest preambles that take the consecutive lock phase after a strong detection
  localparam [NPL_FRM_NPRE_W-1:0] LONG_PRE_K31 = 8'd32;
  localparam [NPL_FRM_NPRE_W-1:0] LONG_PRE_K127 = 8'd48;

  // configuration
  wire                 fine_d8 = cfg[NPL_TRK_FINE_D8];
  wire [          1:0] fine_pairs = cfg[NPL_TRK_FINE_PAIRS_LSB+:NPL_TRK_FINE_PAIRS_W];
  wire [          3:0] zk_skip = cfg[NPL_TRK_ZK_SKIP_LSB+:NPL_TRK_ZK_SKIP_W];
  wire [          3:0] lead = cfg[NPL_TRK_LEAD_LSB+:NPL_TRK_LEAD_W];
  wire                 ls_en = cfg[NPL_TRK_LS_EN];
  wire [          7:0] fit_min = cfg[NPL_TRK_FIT_MIN_LSB+:NPL_TRK_FIT_MIN_W];
  wire                 slip_en = cfg[NPL_TRK_SLIP_EN];
  wire [   FREQ_W-1:0] freq_init = cfg[NPL_TRK_FREQ_INIT_LSB+:NPL_TRK_FREQ_W];
  wire [          7:0] trim_value = cfg[NPL_TRK_TRIM_VALUE_LSB+:8];
  wire [          7:0] trim_min = cfg[NPL_TRK_TRIM_MIN_LSB+:8];
  wire [          7:0] trim_max = cfg[NPL_TRK_TRIM_MAX_LSB+:8];
  wire                 trim_auto = cfg[NPL_TRK_TRIM_AUTO];
  wire [         15:0] trim_gain = cfg[NPL_TRK_TRIM_GAIN_LSB+:NPL_TRK_TRIM_GAIN_W];
  wire [          7:0] trim_step = cfg[NPL_TRK_TRIM_STEP_LSB+:NPL_TRK_TRIM_STEP_W];
  wire [          6:0] code_len = cfg_frm[NPL_FRM_K_LSB+:NPL_FRM_K_W];
  wire [          2:0] spread_log2 = cfg_frm[NPL_FRM_LLOG2_LSB+:NPL_FRM_LLOG2_W];
  wire [         15:0] ratio = cfg_frm[NPL_FRM_RATIO_LSB+:NPL_FRM_RATIO_W];
  wire [NPL_FRM_NPRE_W-1:0] preamble_len = cfg_frm[NPL_FRM_NPRE_LSB+:NPL_FRM_NPRE_W];
  wire                 long_preamble = preamble_len >= (code_len[NPL_FRM_K_W-1] ? LONG_PRE_K127 : LONG_PRE_K31);

  // symbol period and search segment
  reg  [NPL_TAP_W-1:0] period;
  reg                  half_segment;

  // the code boundary is placed P/8 into the grid, rounded up to a lane multiple and at most 64
  wire [NPL_TAP_W-1:0] period_next = {3'd0, code_len} << spread_log2;
  wire [NPL_TAP_W-1:0] peak_blocks = {6'd0, period_next[NPL_TAP_W-1:6]} + {9'd0, |period_next[5:0]};
  wire [NPL_TAP_W-1:0] peak_round = peak_blocks << 3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period       <= {NPL_TAP_W{1'b0}};
      half_segment <= 1'b0;
      trk_peak_tap <= PEAK_TAP_MAX;
    end else begin
      period       <= period_next;
      half_segment <= (period_next > 10'd508);
      if (sfd_phase == NPL_PH_IDLE) trk_peak_tap <= (peak_round > PEAK_TAP_MAX) ? PEAK_TAP_MAX : peak_round;
    end
  end

  // receive phase
  wire               idle = (sfd_phase == NPL_PH_IDLE);
  wire               searching = (sfd_phase == NPL_PH_SEARCH);
  wire               frame_active = !idle && !searching;

  // estimators
  wire               freq_load;
  wire [ FREQ_W-1:0] freq_est;
  wire               phase_add;
  wire [       31:0] phase_step;
  wire               lock_req;
  wire [DRIFT_W-1:0] drift_rate;
  wire               adjust_vld;
  wire [DRIFT_W-1:0] adjust;
  wire [        9:0] drift_mid;
  wire               window_slip;
  wire [        7:0] timing_last;
  wire [        3:0] timing_count;
  wire               trim_vld;
  wire [       15:0] trim_delta;
  wire               fine_done;
  wire               zk_missed;
  wire [        8:0] fit_count;
  wire [       31:0] fit_slope;

  npl_trk_est u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .idle           (idle),
      .searching      (searching),
      .code_len       (code_len),
      .spread_log2    (spread_log2),
      .long_preamble  (long_preamble),
      .half_segment   (half_segment),
      .ratio          (ratio),
      .fine_d8        (fine_d8),
      .fine_pairs_log2(fine_pairs),
      .zk_skip        (zk_skip),
      .lead           (lead),
      .ls_en          (ls_en),
      .fit_min        (fit_min),
      .freq_init      (freq_init),
      .trim_gain      (trim_gain),
      .acq_det        (acq_det),
      .acq_det_strong (acq_det_strong),
      .acq_det_bin    (acq_det_bin),
      .acq_det_diff_i (acq_det_diff_i),
      .acq_det_diff_q (acq_det_diff_q),
      .acq_det_qsum_i (acq_det_qsum_i),
      .acq_det_qsum_q (acq_det_qsum_q),
      .zk_vld         (sfd_zk_vld),
      .zk_i           (sfd_zk_i),
      .zk_q           (sfd_zk_q),
      .zk_commit      (sfd_zk_commit),
      .zk_diff_i      (sfd_zk_diff_i),
      .zk_diff_q      (sfd_zk_diff_q),
      .zk_noise_i     (sfd_zk_noise_i),
      .zk_noise_q     (sfd_zk_noise_q),
      .zk_split       (sfd_zk_split),
      .drift_mid      (drift_mid),
      .window_slip    (window_slip),
      .sfd_det        (sfd_sfd_det),
      .freq_load      (freq_load),
      .freq_est       (freq_est),
      .phase_add      (phase_add),
      .phase_step     (phase_step),
      .lock_req       (lock_req),
      .lock_pulse     (trk_lock),
      .ppm_vld        (trk_ppm_vld),
      .ppm            (trk_ppm),
      .ppm_full       (trk_ppm_full),
      .ppm_src        (trk_ppm_src),
      .drift_rate     (drift_rate),
      .adjust_vld     (adjust_vld),
      .adjust         (adjust),
      .timing_last    (timing_last),
      .timing_count   (timing_count),
      .trim_vld       (trim_vld),
      .trim_delta     (trim_delta),
      .fine_done      (fine_done),
      .zk_missed      (zk_missed),
      .fit_count      (fit_count),
      .fit_slope      (fit_slope)
  );

  // derotation
  wire                           rot_vld;
  wire [NPL_LANES*NPL_TRK_W-1:0] rot_i;
  wire [NPL_LANES*NPL_TRK_W-1:0] rot_q;
  wire [             FREQ_W-1:0] nco_freq;

  npl_trk_nco #(
      .LANES   (NPL_LANES),
      .SAMPLE_W(NPL_TRK_W),
      .FREQ_W  (FREQ_W),
      .PHASE_W (32)
  ) u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_vld    (fe_vld),
      .in_i      (fe_i),
      .in_q      (fe_q),
      .freq_load (freq_load),
      .freq_value(freq_est),
      .phase_add (phase_add),
      .phase_step(phase_step),
      .freq      (nco_freq),
      .out_vld   (rot_vld),
      .out_i     (rot_i),
      .out_q     (rot_q)
  );

  // grid, realignment and slips
  wire       locked;
  wire [6:0] fill;
  wire       overflow;

  // The first estimate after the lock pulse carries the fine rate, whose sign places the accumulator. The
  // placement needs d to hold the pulse offset and the rate to be the fine one, so it waits for a
  // correction, a split window and an estimate that is not the coarse one.
  reg        place_armed;
  wire       place = place_armed && trk_ppm_vld && slip_en && sfd_zk_split && (timing_count != 4'd0) &&
                     (trk_ppm_src != NPL_PPM_SRC_COARSE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_armed <= 1'b0;
    end else if (srst || !frame_active || trk_ppm_vld) begin
      place_armed <= 1'b0;
    end else if (trk_lock) begin
      place_armed <= 1'b1;
    end
  end

  npl_trk_align #(
      .LANES   (NPL_LANES),
      .SAMPLE_W(NPL_TRK_W),
      .TAP_W   (NPL_TAP_W),
      .DEPTH   (BUFFER_DEPTH),
      .DRIFT_W (DRIFT_W)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .in_vld      (rot_vld),
      .in_i        (rot_i),
      .in_q        (rot_q),
      .period      (period),
      .preamble_len(preamble_len),
      .lock_req    (lock_req),
      .det_tap     (acq_det_tap),
      .peak_tap    (trk_peak_tap),
      .release_lock(!frame_active),
      .drift_rate  (slip_en ? drift_rate : {DRIFT_W{1'b0}}),
      .adjust_vld  (slip_en && adjust_vld),
      .adjust      (adjust),
      .place       (place),
      .locked      (locked),
      .out_vld     (trk_vld),
      .out_i       (trk_i),
      .out_q       (trk_q),
      .out_tap     (trk_tap),
      .slip        (trk_slip),
      .slip_dir    (trk_slip_dir),
      .fill        (fill),
      .overflow    (overflow),
      .drift_mid   (drift_mid),
      .window_slip (window_slip)
  );

  assign trk_fill = fill;
  assign trk_drift_rate = slip_en ? drift_rate : {DRIFT_W{1'b0}};

  // crystal trim
  npl_trk_trim u_trim (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .load_cmd    (hif_cmd[NPL_CMD_TRIM_LOAD]),
      .hold        (rrc_trim_hold),
      .auto_en     (trim_auto),
      .frame_active(frame_active),
      .searching   (searching),
      .trim_value  (trim_value),
      .trim_min    (trim_min),
      .trim_max    (trim_max),
      .trim_step   (trim_step),
      .delta_vld   (trim_vld),
      .delta       (trim_delta),
      .take        (rrc_trim_take),
      .trim        (trk_trim)
  );

  // net slips since lock
  reg [7:0] slip_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_count <= 8'd0;
    end else if (srst || lock_req) begin
      slip_count <= 8'd0;
    end else if (trk_slip) begin
      slip_count <= trk_slip_dir ? slip_count - 8'd1 : slip_count + 8'd1;
    end
  end

  // status
  assign trk_stat[31:0]   = {slip_count, timing_count, zk_missed, overflow, fine_done, locked, trk_ppm};
  assign trk_stat[63:32]  = {{(32 - FREQ_W) {nco_freq[FREQ_W-1]}}, nco_freq};
  assign trk_stat[95:64]  = fit_slope;
  assign trk_stat[127:96] = {timing_last, trk_trim, fill, fit_count};

endmodule
