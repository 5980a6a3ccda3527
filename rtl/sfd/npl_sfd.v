module npl_sfd #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    cfg,
    cfg_frm,
    hif_sfd_tbl,
    rrc_rx_arm,
    rrc_rx_stop,
    rrc_abort,
    acq_mf_vld,
    acq_mf_i,
    acq_mf_q,
    acq_mf_tap,
    acq_det,
    trk_lock,
    trk_slip,
    trk_slip_dir,
    trk_fill,
    trk_peak_tap,
    trk_ppm_vld,
    trk_ppm,
    fp_done,
    fp_bank,
    fp_tap,
    fp_frac,
    fp_joint,
    sts_chk_done,
    pay_rx_phr_vld,
    pay_rx_phr_ok,
    pay_rx_len,
    pay_rx_done,
    sfd_systime,
    sfd_phase,
    sfd_mf_mode,
    sfd_frame_active,
    sfd_commit_vld,
    sfd_commit,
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
    sfd_fp_start,
    sfd_fp_bank,
    sfd_data_sym,
    sfd_rx_end,
    sfd_rx_status,
    sfd_end_wait,
    sfd_ts_vld,
    sfd_ts,
    sfd_ts_joint,
    sfd_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sfd_regs.vh"

  localparam LANES = NPL_LANES;
  localparam STS_LEN = CIR_TAPS;
  localparam DATA_LEN = 128;
  localparam SIGMA_W = 12;
  localparam SUMS_W = 16;
  localparam CYC_W = 24;
  localparam ZS_W = 16;
  localparam RN_W = 16;
  localparam E_W = 2 * ZS_W + 1;
  localparam PROJ_W = NPL_ZK_W + RN_W + 1;
  localparam R_W = NPL_ZK_W + 8;
  localparam [3:0] LOSS_LAST = 4'd15;
  localparam REF_LEAK = 3;
  localparam LOSS_W = E_W + 5;
  localparam SLIP_DELAY_W = 7;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  input wire [NPL_SFD_MAX*NPL_TERN_W-1:0] hif_sfd_tbl;
  input wire rrc_rx_arm;
  input wire rrc_rx_stop;
  input wire rrc_abort;
  input wire acq_mf_vld;
  input wire [LANES*NPL_MF_W-1:0] acq_mf_i;
  input wire [LANES*NPL_MF_W-1:0] acq_mf_q;
  input wire [NPL_TAP_W-1:0] acq_mf_tap;
  input wire acq_det;
  input wire trk_lock;
  input wire trk_slip;
  input wire trk_slip_dir;
  input wire [6:0] trk_fill;
  input wire [NPL_TAP_W-1:0] trk_peak_tap;
  input wire trk_ppm_vld;
  input wire [NPL_PPM_W-1:0] trk_ppm;
  input wire fp_done;
  input wire fp_bank;
  input wire [NPL_TAP_W-1:0] fp_tap;
  input wire [NPL_FRAC_W-1:0] fp_frac;
  input wire fp_joint;
  input wire sts_chk_done;
  input wire pay_rx_phr_vld;
  input wire pay_rx_phr_ok;
  input wire [6:0] pay_rx_len;
  input wire pay_rx_done;
  output reg [NPL_TS_W-1:0] sfd_systime;
  output reg [NPL_PH_W-1:0] sfd_phase;
  output reg [NPL_MF_MODE_W-1:0] sfd_mf_mode;
  output wire sfd_frame_active;
  output reg sfd_commit_vld;
  output reg sfd_commit;
  output reg sfd_zk_vld;
  output reg [NPL_ZK_W-1:0] sfd_zk_i;
  output reg [NPL_ZK_W-1:0] sfd_zk_q;
  output reg sfd_zk_commit;
  output reg [NPL_ZK_W-1:0] sfd_zk_diff_i;
  output reg [NPL_ZK_W-1:0] sfd_zk_diff_q;
  output reg [NPL_ZK_W-1:0] sfd_zk_noise_i;
  output reg [NPL_ZK_W-1:0] sfd_zk_noise_q;
  output reg sfd_zk_split;
  output reg sfd_sfd_det;
  output wire sfd_fp_start;
  output wire sfd_fp_bank;
  output wire sfd_data_sym;
  output wire sfd_rx_end;
  output wire [NPL_STAT_W-1:0] sfd_rx_status;
  output wire sfd_end_wait;
  output wire sfd_ts_vld;
  output wire [NPL_TS_W-1:0] sfd_ts;
  output wire sfd_ts_joint;
  output wire [NPL_STS_BITS-1:0] sfd_stat;

  // configuration, with the inputs this unit does not read gathered for lint
  wire unused_inputs = &{1'b0, cfg, cfg_frm, sts_chk_done, pay_rx_len, 1'b0};
  wire [NPL_SFD_ZK_WIN_W-1:0] cfg_zk_win = cfg[NPL_SFD_ZK_WIN_LSB+:NPL_SFD_ZK_WIN_W];
  wire [NPL_SFD_ACC_SKIP_W-1:0] cfg_acc_skip = cfg[NPL_SFD_ACC_SKIP_LSB+:NPL_SFD_ACC_SKIP_W];
  wire [NPL_SFD_TIMEOUT_W-1:0] cfg_timeout = cfg[NPL_SFD_TIMEOUT_LSB+:NPL_SFD_TIMEOUT_W];
  wire [NPL_SFD_ZERO_SHIFT_W-1:0] cfg_zero_shift = cfg[NPL_SFD_ZERO_SHIFT_LSB+:NPL_SFD_ZERO_SHIFT_W];
  wire [NPL_SFD_MAX_ERR_W-1:0] cfg_max_err = cfg[NPL_SFD_MAX_ERR_LSB+:NPL_SFD_MAX_ERR_W];
  wire [NPL_SFD_SOFT_K_W-1:0] cfg_soft_k = cfg[NPL_SFD_SOFT_K_LSB+:NPL_SFD_SOFT_K_W];
  wire [NPL_SFD_RX_LAT_W-1:0] cfg_rx_lat = cfg[NPL_SFD_RX_LAT_LSB+:NPL_SFD_RX_LAT_W];
  wire [NPL_SFD_ANT_DELAY_W-1:0] cfg_ant_delay = cfg[NPL_SFD_ANT_DELAY_LSB+:NPL_SFD_ANT_DELAY_W];
  wire [NPL_FRM_K_W-1:0] frm_k = cfg_frm[NPL_FRM_K_LSB+:NPL_FRM_K_W];
  wire [NPL_FRM_LLOG2_W-1:0] frm_llog2 = cfg_frm[NPL_FRM_LLOG2_LSB+:NPL_FRM_LLOG2_W];
  wire [NPL_FRM_NSFD_W-1:0] frm_nsfd = cfg_frm[NPL_FRM_NSFD_LSB+:NPL_FRM_NSFD_W];
  wire [NPL_FRM_NSTS_W-1:0] frm_nsts = cfg_frm[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W];

  reg [NPL_TAP_W:0] sym_len;
  reg [SLIP_DELAY_W-1:0] slip_delay;
  wire [NPL_TAP_W:0] sym_len_next = {4'd0, frm_k} << frm_llog2;
  wire [NPL_TAP_W:0] slip_span = sym_len_next - ({{NPL_TAP_W{1'b0}}, 1'b1} << (frm_llog2 + 3'd1));

  // A slip counts for the symbol whose correlation window at the peak tap it enters before the middle.
  // The delay is taken while the receiver is idle and held through a receive.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_len    <= 11'd508;
      slip_delay <= 7'd43;
    end else begin
      sym_len <= sym_len_next;
      if (sfd_phase == NPL_PH_IDLE) slip_delay <= slip_span[SLIP_DELAY_W+3:4] + 7'd4 + trk_peak_tap[9:3];
    end
  end

  // system time, left alone by the soft reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sfd_systime <= {NPL_TS_W{1'b0}};
    else sfd_systime <= sfd_systime + NPL_TICK_CYCLE;
  end

  // slips, delayed to line up with the correlator output
  localparam SLIP_LINE = 1 << SLIP_DELAY_W;
  reg [SLIP_LINE-1:0] slip_line;
  reg [SLIP_LINE-1:0] slip_dir_line;
  reg signed [SIGMA_W-1:0] sigma;
  wire slip_late = slip_line[slip_delay];
  wire slip_dir_late = slip_dir_line[slip_delay];

  // The grid of the first accumulated beat already holds the slips that left the realigner up to six
  // cycles before it (see fill_s1), so those are dropped from the line there and counted once.
  localparam GRID_KEEP = 6;
  reg grid_run;
  wire grid_first;
  wire [SLIP_LINE-1:0] slip_next = {slip_line[SLIP_LINE-2:0], trk_slip && !srst};
  wire [SLIP_LINE-1:0] slip_keep = {{(SLIP_LINE - GRID_KEEP) {1'b0}}, {GRID_KEEP{1'b1}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_line     <= {SLIP_LINE{1'b0}};
      slip_dir_line <= {SLIP_LINE{1'b0}};
    end else begin
      slip_line     <= grid_first ? slip_next & slip_keep : slip_next;
      slip_dir_line <= {slip_dir_line[SLIP_LINE-2:0], trk_slip_dir};
    end
  end

  // receive phases
  reg [NPL_PH_W-1:0] phase_n;
  reg end_n;
  reg [NPL_STAT_W-1:0] status_n;
  reg matched;
  reg timed_out;
  reg lost;
  wire last_sts_end;
  wire gap_start;
  wire data_over;
  wire stop = srst || rrc_abort || rrc_rx_stop;

  always @(*) begin
    phase_n  = sfd_phase;
    end_n    = 1'b0;
    status_n = NPL_ST_OK;
    case (sfd_phase)
      NPL_PH_IDLE: if (rrc_rx_arm) phase_n = NPL_PH_SEARCH;
      NPL_PH_SEARCH: if (acq_det) phase_n = NPL_PH_LOCK;
      NPL_PH_LOCK: if (trk_lock) phase_n = NPL_PH_ACCUM;
      NPL_PH_ACCUM: begin
        if (matched) phase_n = NPL_PH_STS;
        else if (timed_out) begin
          phase_n  = NPL_PH_IDLE;
          end_n    = 1'b1;
          status_n = NPL_ST_SFD_TIMEOUT;
        end else if (lost) phase_n = NPL_PH_SEARCH;
      end
      NPL_PH_STS: begin
        if (last_sts_end) phase_n = NPL_PH_DATA;
        else if (gap_start) phase_n = NPL_PH_GAP;
      end
      NPL_PH_GAP: if (last_sts_end) phase_n = NPL_PH_DATA;
      NPL_PH_DATA: begin
        if (pay_rx_done) begin
          phase_n = NPL_PH_IDLE;
          end_n   = 1'b1;
        end else if ((pay_rx_phr_vld && !pay_rx_phr_ok) || data_over) begin
          phase_n  = NPL_PH_IDLE;
          end_n    = 1'b1;
          status_n = NPL_ST_PHR_ERROR;
        end
      end
      default: phase_n = NPL_PH_IDLE;
    endcase
    if (stop) begin
      phase_n = NPL_PH_IDLE;
      end_n   = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_phase   <= NPL_PH_IDLE;
      sfd_mf_mode <= NPL_MF_OFF;
    end else begin
      sfd_phase <= phase_n;
      case (phase_n)
        NPL_PH_SEARCH, NPL_PH_LOCK, NPL_PH_ACCUM: sfd_mf_mode <= NPL_MF_PRE;
        NPL_PH_STS, NPL_PH_GAP: sfd_mf_mode <= NPL_MF_STS;
        NPL_PH_DATA: sfd_mf_mode <= NPL_MF_DATA;
        default: sfd_mf_mode <= NPL_MF_OFF;
      endcase
    end
  end

  assign sfd_frame_active = (sfd_phase != NPL_PH_IDLE) && (sfd_phase != NPL_PH_SEARCH);
  // lag 0 is on lane 0 or lane 4, as the STS started
  wire data_lag0 = (acq_mf_tap == {NPL_TAP_W{1'b0}}) || ({1'b0, acq_mf_tap} + 11'd8 > DATA_LEN[NPL_TAP_W:0]);
  assign sfd_data_sym = acq_mf_vld && data_lag0 && (sfd_phase == NPL_PH_DATA) && (sfd_mf_mode == NPL_MF_DATA);

  // The matched filter gives the first word of a new mode four cycles after the mode is set, so
  // each word takes its mode from this line. A preamble tap wrap still in flight at the match is
  // then never counted as lag 0 of the STS.
  localparam MODE_DELAY = 4;
  reg [MODE_DELAY*NPL_MF_MODE_W-1:0] mode_line;
  wire [NPL_MF_MODE_W-1:0] mode_s0 = mode_line[MODE_DELAY*NPL_MF_MODE_W-1-:NPL_MF_MODE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mode_line <= {MODE_DELAY{NPL_MF_OFF}};
    else mode_line <= {mode_line[(MODE_DELAY-1)*NPL_MF_MODE_W-1:0], sfd_mf_mode};
  end

  // correlator input registers
  reg vld_s1;
  reg [NPL_TAP_W-1:0] tap_s1;
  reg [NPL_MF_MODE_W-1:0] mode_s1;
  reg [NPL_TS_W-1:0] time_s1;
  reg [LANES*NPL_MF_W-1:0] mf_i_s1;
  reg [LANES*NPL_MF_W-1:0] mf_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= acq_mf_vld && !srst;
    end
  end

  always @(posedge clk) begin
    tap_s1  <= acq_mf_tap;
    mode_s1 <= mode_s0;
    time_s1 <= sfd_systime;
    mf_i_s1 <= acq_mf_i;
    mf_q_s1 <= acq_mf_q;
  end

  // realigner fill that goes with the word at stage 1, which left the tracker six cycles ago
  localparam FILL_W = 7;
  localparam FILL_DELAY = 6;
  reg [FILL_DELAY*FILL_W-1:0] fill_line;
  wire [FILL_W-1:0] fill_s1 = fill_line[FILL_DELAY*FILL_W-1-:FILL_W];

  always @(posedge clk) begin
    fill_line <= {fill_line[(FILL_DELAY-1)*FILL_W-1:0], trk_fill};
  end

  // symbol boundaries on the correlator stream
  wire [NPL_TAP_W:0] mode_len = (mode_s1 == NPL_MF_STS) ? STS_LEN[NPL_TAP_W:0] :
                                (mode_s1 == NPL_MF_DATA) ? DATA_LEN[NPL_TAP_W:0] : sym_len;
  wire [NPL_TAP_W:0] tap_ext = {1'b0, tap_s1};
  wire beat_start = vld_s1 && ((tap_s1 == {NPL_TAP_W{1'b0}}) || (tap_ext + 11'd8 > mode_len));
  wire beat_end = vld_s1 && (tap_ext + 11'd8 >= mode_len);
  wire [NPL_TAP_W:0] start_lane = (tap_s1 == {NPL_TAP_W{1'b0}}) ? 11'd0 : mode_len - tap_ext;

  // peak and noise windows
  wire signed [NPL_ZK_W-1:0] z_i;
  wire signed [NPL_ZK_W-1:0] z_q;
  wire signed [NPL_ZK_W-1:0] dz_i;
  wire signed [NPL_ZK_W-1:0] dz_q;
  wire z_done;
  wire signed [NPL_ZK_W-1:0] noise_i;
  wire signed [NPL_ZK_W-1:0] noise_q;
  wire noise_done;
  wire signed [NPL_ZK_W-1:0] noise_hold_i;
  wire signed [NPL_ZK_W-1:0] noise_hold_q;

  npl_sfd_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .vld_s0      (acq_mf_vld && !srst),
      .tap_s0      (acq_mf_tap),
      .mode_s0     (sfd_mf_mode),
      .mf_i_s1     (mf_i_s1),
      .mf_q_s1     (mf_q_s1),
      .sym_len     (sym_len),
      .trk_peak_tap(trk_peak_tap),
      .cfg_zk_win  (cfg_zk_win),
      .z_i         (z_i),
      .z_q         (z_q),
      .dz_i        (dz_i),
      .dz_q        (dz_q),
      .z_done      (z_done),
      .noise_i     (noise_i),
      .noise_q     (noise_q),
      .noise_done  (noise_done),
      .noise_hold_i(noise_hold_i),
      .noise_hold_q(noise_hold_q)
  );


  // classification against the phase reference
  reg signed [R_W-1:0] ref_i;
  reg signed [R_W-1:0] ref_q;
  reg signed [RN_W-1:0] rn_i;
  reg signed [RN_W-1:0] rn_q;
  reg [E_W-1:0] energy_avg;
  reg have_ref;
  wire signed [R_W-1:0] ref_i_leak = ref_i - (ref_i >>> REF_LEAK);
  wire signed [R_W-1:0] ref_q_leak = ref_q - (ref_q >>> REF_LEAK);

  // the squares are shared with the noise window, which never closes in the cycle of a peak window
  wire signed [ZS_W-1:0] zs_i = noise_done ? noise_i[NPL_ZK_W-1:NPL_ZK_W-ZS_W] : z_i[NPL_ZK_W-1:NPL_ZK_W-ZS_W];
  wire signed [ZS_W-1:0] zs_q = noise_done ? noise_q[NPL_ZK_W-1:NPL_ZK_W-ZS_W] : z_q[NPL_ZK_W-1:NPL_ZK_W-ZS_W];

  reg signed [2*ZS_W-1:0] sq_i_s4;
  reg signed [2*ZS_W-1:0] sq_q_s4;
  reg signed [PROJ_W-1:0] proj_i_s4;
  reg signed [PROJ_W-1:0] proj_q_s4;
  reg done_s4;
  reg signed [NPL_ZK_W-1:0] z_i_s4;
  reg signed [NPL_ZK_W-1:0] z_q_s4;
  reg signed [NPL_ZK_W-1:0] dz_i_s4;
  reg signed [NPL_ZK_W-1:0] dz_q_s4;

  reg noise_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s4  <= 1'b0;
      noise_s4 <= 1'b0;
    end else begin
      done_s4  <= z_done && !srst;
      noise_s4 <= noise_done && !srst;
    end
  end

  always @(posedge clk) begin
    sq_i_s4   <= zs_i * zs_i;
    sq_q_s4   <= zs_q * zs_q;
    proj_i_s4 <= z_i * rn_i;
    proj_q_s4 <= z_q * rn_q;
    z_i_s4    <= z_i;
    z_q_s4    <= z_q;
    dz_i_s4   <= dz_i;
    dz_q_s4   <= dz_q;
  end

  wire [E_W-1:0] energy = sq_i_s4 + sq_q_s4;
  wire signed [E_W:0] energy_diff = $signed({1'b0, energy}) - $signed({1'b0, energy_avg});
  wire signed [E_W:0] energy_step = energy_diff >>> 3;
  wire signed [PROJ_W:0] proj = proj_i_s4 + proj_q_s4;

  // symbol bookkeeping
  reg [7:0] acc_syms;
  reg [7:0] commits;
  reg [4:0] hist_count;
  reg [7:0] count_pos;
  reg [7:0] count_neg;
  reg [7:0] count_zero;

  localparam REF_STEP = (R_W - RN_W) / 2;
  wire ref_fits_narrow = (ref_i[R_W-1:RN_W-1] == {(R_W - RN_W + 1) {ref_i[R_W-1]}}) &&
      (ref_q[R_W-1:RN_W-1] == {(R_W - RN_W + 1) {ref_q[R_W-1]}});
  wire ref_fits_mid = (ref_i[R_W-1:RN_W+REF_STEP-1] == {(R_W - RN_W - REF_STEP + 1) {ref_i[R_W-1]}}) &&
      (ref_q[R_W-1:RN_W+REF_STEP-1] == {(R_W - RN_W - REF_STEP + 1) {ref_q[R_W-1]}});
  wire in_accum = sfd_phase == NPL_PH_ACCUM;

  // loss of signal: the peak-window energy over a block of symbols against twice the noise-window energy
  reg [LOSS_W-1:0] loss_peak;
  reg [LOSS_W-1:0] loss_noise;
  reg [3:0] loss_count;
  wire [LOSS_W-1:0] loss_peak_n = loss_peak + {{(LOSS_W - E_W) {1'b0}}, energy};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_peak  <= {LOSS_W{1'b0}};
      loss_noise <= {LOSS_W{1'b0}};
      loss_count <= 4'd0;
      lost       <= 1'b0;
    end else if (srst || !in_accum) begin
      loss_peak  <= {LOSS_W{1'b0}};
      loss_noise <= {LOSS_W{1'b0}};
      loss_count <= 4'd0;
      lost       <= 1'b0;
    end else begin
      lost <= 1'b0;
      if (noise_s4) begin
        loss_noise <= loss_noise + {{(LOSS_W - E_W) {1'b0}}, energy};
      end
      if (done_s4) begin
        loss_count <= loss_count + 4'd1;
        if (loss_count == LOSS_LAST) begin
          lost       <= loss_peak_n <= {loss_noise[LOSS_W-2:0], 1'b0};
          loss_peak  <= {LOSS_W{1'b0}};
          loss_noise <= {LOSS_W{1'b0}};
        end else begin
          loss_peak <= loss_peak_n;
        end
      end
    end
  end
  wire skipping = acc_syms < {4'd0, cfg_acc_skip};
  // The first symbol that reaches the energy of the last z_k in LOCK becomes the reference. A weaker one
  // before it is classified 0, so that an accumulation that starts late in the preamble or in the SFD
  // never takes an empty SFD symbol as its reference.
  reg [E_W-1:0] lock_energy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock_energy <= {E_W{1'b0}};
    else if (srst || sfd_phase == NPL_PH_IDLE || sfd_phase == NPL_PH_SEARCH) lock_energy <= {E_W{1'b0}};
    else if (done_s4 && sfd_phase == NPL_PH_LOCK) lock_energy <= energy;
  end

  wire ref_strong = energy >= (lock_energy >> cfg_zero_shift);
  wire forced = in_accum && !skipping && !have_ref && ref_strong;
  reg [NPL_CLASS_W-1:0] sym_class;

  always @(*) begin
    if (forced) sym_class = NPL_CLASS_POS;
    else if (!have_ref || energy < (energy_avg >> cfg_zero_shift)) sym_class = NPL_CLASS_ZERO;
    else if (!proj[PROJ_W]) sym_class = NPL_CLASS_POS;
    else sym_class = NPL_CLASS_NEG;
  end

  wire classify = done_s4 && in_accum && !skipping;
  wire commit_now = classify && (sym_class == NPL_CLASS_POS);

  // SFD match
  wire match_now;
  wire match_decided;

  npl_sfd_match #(
      .ZS_W(ZS_W),
      .E_W (E_W)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .srst       (srst),
      .in_accum   (in_accum),
      .symbol_done(done_s4),
      .classify   (classify),
      .sym_class  (sym_class),
      .z_i        (z_i_s4[NPL_ZK_W-1:NPL_ZK_W-ZS_W]),
      .z_q        (z_q_s4[NPL_ZK_W-1:NPL_ZK_W-ZS_W]),
      .energy     (energy),
      .energy_avg (energy_avg),
      .have_ref   (have_ref),
      .hist_count (hist_count),
      .frm_nsfd   (frm_nsfd),
      .hif_sfd_tbl(hif_sfd_tbl),
      .cfg_max_err(cfg_max_err),
      .cfg_soft_k (cfg_soft_k),
      .decided    (match_decided),
      .match_now  (match_now)
  );

  // symbol start times and slip counts
  reg [NPL_TS_W-1:0] start_ts;
  reg signed [SIGMA_W-1:0] start_sigma;
  reg [NPL_CYC_W-1:0] start_cyc;
  reg [NPL_CYC_W-1:0] first_cyc;
  reg signed [SUMS_W-1:0] sum_sigma;
  reg [CYC_W-1:0] sum_cyc;
  reg [NPL_TS_W-1:0] bnd_ts;
  reg [2:0] bnd_lane;
  reg [2:0] start_lane_q;
  reg [NPL_TS_W-1:0] grid_time;

  // Time of a beat on the unslipped grid: the first beat after lock keeps its system time and every later
  // beat adds one cycle, because the realigner takes slips up in its buffer and a beat always carries eight
  // grid samples.
  // The first beat is moved back by the samples that the realigner held when it sent that word.
  assign grid_first = (sfd_phase == NPL_PH_ACCUM) && vld_s1 && !grid_run;
  wire [NPL_TS_W-1:0] beat_grid_time = grid_run ? grid_time + NPL_TICK_CYCLE :
                                                  time_s1 - {{(NPL_TS_W - 14) {1'b0}}, fill_s1, 7'd0};
  reg [CYC_W-1:0] bnd_rel_cyc;
  wire fp_pre_seen;
  wire [NPL_PPM_W-1:0] ppm;
  wire ts_go;
  wire [NPL_CYC_W-1:0] rel_cyc = start_cyc - first_cyc;

  // lanes are 0 to 7, the history keeps 15 older classes and offsets stay under 2^24 cycles
  wire unused_bits = &{1'b0, slip_span[3:0], noise_i[NPL_ZK_W-ZS_W-1:0], noise_q[NPL_ZK_W-ZS_W-1:0], start_lane[NPL_TAP_W:3], energy_step[E_W],
                       rel_cyc[NPL_CYC_W-1:CYC_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sigma        <= {SIGMA_W{1'b0}};
      start_ts     <= {NPL_TS_W{1'b0}};
      start_lane_q <= 3'd0;
      grid_time    <= {NPL_TS_W{1'b0}};
      grid_run     <= 1'b0;
      start_sigma  <= {SIGMA_W{1'b0}};
      start_cyc    <= {NPL_CYC_W{1'b0}};
    end else begin
      if (sfd_phase == NPL_PH_LOCK || (sfd_phase == NPL_PH_ACCUM && !grid_run)) sigma <= {SIGMA_W{1'b0}};
      else if (slip_late) sigma <= slip_dir_late ? sigma + 1'b1 : sigma - 1'b1;
      if (sfd_phase != NPL_PH_ACCUM) grid_run <= 1'b0;
      else if (vld_s1) begin
        grid_time <= beat_grid_time;
        grid_run  <= 1'b1;
      end
      if (beat_start && mode_s1 == NPL_MF_PRE) begin
        start_ts    <= beat_grid_time;
        start_lane_q <= start_lane[2:0];
        start_sigma <= sigma;
        start_cyc   <= time_s1[NPL_TS_W-1:10];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_i          <= {R_W{1'b0}};
      ref_q          <= {R_W{1'b0}};
      rn_i           <= {RN_W{1'b0}};
      rn_q           <= {RN_W{1'b0}};
      energy_avg     <= {E_W{1'b0}};
      have_ref       <= 1'b0;
      acc_syms       <= 8'd0;
      commits        <= 8'd0;
      hist_count     <= 5'd0;
      count_pos      <= 8'd0;
      count_neg      <= 8'd0;
      count_zero     <= 8'd0;
      matched        <= 1'b0;
      timed_out      <= 1'b0;
      first_cyc      <= {NPL_CYC_W{1'b0}};
      sum_sigma      <= {SUMS_W{1'b0}};
      sum_cyc        <= {CYC_W{1'b0}};
      bnd_ts         <= {NPL_TS_W{1'b0}};
      bnd_lane       <= 3'd0;
      bnd_rel_cyc    <= {CYC_W{1'b0}};
      sfd_commit_vld <= 1'b0;
      sfd_commit     <= 1'b0;
      sfd_zk_vld     <= 1'b0;
      sfd_zk_i       <= {NPL_ZK_W{1'b0}};
      sfd_zk_q       <= {NPL_ZK_W{1'b0}};
      sfd_zk_diff_i  <= {NPL_ZK_W{1'b0}};
      sfd_zk_diff_q  <= {NPL_ZK_W{1'b0}};
      sfd_zk_noise_i <= {NPL_ZK_W{1'b0}};
      sfd_zk_noise_q <= {NPL_ZK_W{1'b0}};
      sfd_zk_split   <= 1'b0;
      sfd_zk_commit  <= 1'b0;
      sfd_sfd_det    <= 1'b0;
    end else if (srst || sfd_phase == NPL_PH_IDLE || sfd_phase == NPL_PH_SEARCH) begin
      have_ref       <= 1'b0;
      acc_syms       <= 8'd0;
      commits        <= 8'd0;
      hist_count     <= 5'd0;
      matched        <= 1'b0;
      timed_out      <= 1'b0;
      sum_sigma      <= {SUMS_W{1'b0}};
      sum_cyc        <= {CYC_W{1'b0}};
      sfd_commit_vld <= 1'b0;
      sfd_zk_vld     <= 1'b0;
      sfd_zk_commit  <= 1'b0;
      sfd_sfd_det    <= 1'b0;
      if (sfd_phase == NPL_PH_SEARCH && !srst) begin
        count_pos  <= 8'd0;
        count_neg  <= 8'd0;
        count_zero <= 8'd0;
      end
    end else begin
      sfd_zk_vld     <= done_s4 && (sfd_phase == NPL_PH_LOCK || in_accum);
      sfd_zk_i       <= z_i_s4;
      sfd_zk_q       <= z_q_s4;
      sfd_zk_diff_i  <= dz_i_s4;
      sfd_zk_diff_q  <= dz_q_s4;
      sfd_zk_noise_i <= noise_hold_i;
      sfd_zk_noise_q <= noise_hold_q;
      sfd_zk_split   <= cfg_zk_win > 3'd1;
      sfd_zk_commit  <= commit_now;
      sfd_commit_vld <= done_s4 && in_accum;
      sfd_commit     <= commit_now;
      sfd_sfd_det    <= match_now;
      matched        <= match_now;
      timed_out      <= match_decided && in_accum && (acc_syms >= cfg_timeout) && !match_now;

      // reference scaled to the multiplier width
      if (ref_fits_narrow) begin
        rn_i <= ref_i[RN_W-1:0];
        rn_q <= ref_q[RN_W-1:0];
      end else if (ref_fits_mid) begin
        rn_i <= ref_i[RN_W+REF_STEP-1:REF_STEP];
        rn_q <= ref_q[RN_W+REF_STEP-1:REF_STEP];
      end else begin
        rn_i <= ref_i[R_W-1:R_W-RN_W];
        rn_q <= ref_q[R_W-1:R_W-RN_W];
      end

      if (done_s4 && in_accum) begin
        acc_syms <= acc_syms + 1'b1;
        if (!skipping) begin
          hist_count <= (hist_count == 5'd31) ? hist_count : hist_count + 1'b1;
          case (sym_class)
            NPL_CLASS_POS: count_pos <= count_pos + 1'b1;
            NPL_CLASS_NEG: count_neg <= count_neg + 1'b1;
            default: count_zero <= count_zero + 1'b1;
          endcase
        end
      end

      // The reference leaks by 1/8 a committed symbol, so it follows the phase drift of a residual offset
      // that the fine estimate left, which a plain sum over 50 symbols lags by a quarter turn at 1.4 ppm.
      if (commit_now) begin
        have_ref <= 1'b1;
        ref_i <= (have_ref ? ref_i_leak : $signed(
            {R_W{1'b0}}
        )) + {{(R_W - NPL_ZK_W) {z_i_s4[NPL_ZK_W-1]}}, z_i_s4};
        ref_q <= (have_ref ? ref_q_leak : $signed(
            {R_W{1'b0}}
        )) + {{(R_W - NPL_ZK_W) {z_q_s4[NPL_ZK_W-1]}}, z_q_s4};
        energy_avg <= have_ref ? energy_avg + energy_step[E_W-1:0] : energy;
        commits <= commits + 1'b1;
        sum_sigma <= sum_sigma + {{(SUMS_W - SIGMA_W) {start_sigma[SIGMA_W-1]}}, start_sigma};
        if (!have_ref) first_cyc <= start_cyc;
        else sum_cyc <= sum_cyc + rel_cyc[CYC_W-1:0];
      end

      if (match_now) begin
        bnd_ts      <= start_ts;
        bnd_lane    <= start_lane_q;
        bnd_rel_cyc <= rel_cyc[CYC_W-1:0];
      end
    end
  end

  // STS, gap and data timeline and the first-path runs
  npl_sfd_timeline u_timeline (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .stop        (stop),
      .phase       (sfd_phase),
      .vld_s1      (vld_s1),
      .mode_s1     (mode_s1),
      .beat_start  (beat_start),
      .beat_end    (beat_end),
      .data_sym    (sfd_data_sym),
      .frm_nsts    (frm_nsts),
      .match_now   (match_now),
      .fp_pre_seen (fp_pre_seen),
      .gap_start   (gap_start),
      .last_sts_end(last_sts_end),
      .data_over   (data_over),
      .fp_start    (sfd_fp_start),
      .fp_bank     (sfd_fp_bank)
  );

  // first-path source, timestamp start and end of reception
  wire [NPL_TAP_W-1:0] ts_tap;
  wire [NPL_FRAC_W-1:0] ts_frac;

  npl_sfd_result u_result (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .stop         (stop),
      .arm_clear    (srst || sfd_phase == NPL_PH_SEARCH || (sfd_phase == NPL_PH_IDLE && rrc_rx_arm)),
      .phase_idle   (sfd_phase == NPL_PH_IDLE),
      .match_now    (match_now),
      .sts_expected (frm_nsts != {NPL_FRM_NSTS_W{1'b0}}),
      .end_now      (end_n),
      .end_status   (status_n),
      .fp_start     (sfd_fp_start),
      .fp_start_bank(sfd_fp_bank),
      .fp_done      (fp_done),
      .fp_bank      (fp_bank),
      .fp_tap       (fp_tap),
      .fp_frac      (fp_frac),
      .fp_joint     (fp_joint),
      .trk_ppm_vld  (trk_ppm_vld),
      .trk_ppm      (trk_ppm),
      .ts_vld       (sfd_ts_vld),
      .fp_pre_seen  (fp_pre_seen),
      .ts_go        (ts_go),
      .ts_tap       (ts_tap),
      .ts_frac      (ts_frac),
      .ts_ppm       (ppm),
      .ts_joint     (sfd_ts_joint),
      .rx_end       (sfd_rx_end),
      .rx_status    (sfd_rx_status),
      .end_wait     (sfd_end_wait)
  );

  // The tap 0 output of the last SFD symbol leaves the matched filter (K - 1) L chips after its window
  // starts, so the next symbol boundary is L chips after it.
  wire [5:0] bnd_chips = {3'd0, bnd_lane} + (6'd1 << frm_llog2);

  npl_sfd_ts #(
      .TS_W  (NPL_TS_W),
      .CYC_W (CYC_W),
      .SUMS_W(SUMS_W),
      .PPM_W (NPL_PPM_W)
  ) u_ts (
      .clk        (clk),
      .rst_n      (rst_n),
      .srst       (srst),
      .go         (ts_go),
      .bnd_ts     (bnd_ts),
      .bnd_chips  (bnd_chips),
      .bnd_rel_cyc(bnd_rel_cyc),
      .sum_sigma  (sum_sigma),
      .sum_cyc    (sum_cyc),
      .commits    (commits),
      .sym_len    (sym_len),
      .fp_tap     (ts_tap),
      .fp_frac    (ts_frac),
      .ppm        (ppm),
      .rx_lat     (cfg_rx_lat),
      .ant_delay  (cfg_ant_delay),
      .ts_vld     (sfd_ts_vld),
      .ts         (sfd_ts)
  );

  assign sfd_stat = {
    8'd0,
    count_zero,
    count_neg,
    count_pos,
    24'd0,
    sfd_ts[NPL_TS_W-1:32],
    sfd_ts[31:0],
    acc_syms,
    sigma[7:0],
    commits,
    sfd_rx_status,
    1'b0,
    sfd_phase
  };

endmodule
