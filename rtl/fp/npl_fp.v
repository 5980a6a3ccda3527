module npl_fp #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    rrc_abort,
    cfg,
    sfd_fp_start,
    sfd_fp_bank,
    cir_fp_rvld,
    cir_fp_rdata,
    cir_exp_pre,
    cir_exp_sts,
    fp_cir_rd,
    fp_cir_bank,
    fp_cir_row,
    fp_busy,
    fp_done,
    fp_bank,
    fp_tap,
    fp_frac,
    fp_peak_tap,
    fp_fp_pow,
    fp_peak_pow,
    fp_noise,
    fp_mpath,
    fp_nlos,
    fp_rake_vld,
    fp_rake_n,
    fp_rake_tap,
    fp_rake_wi,
    fp_rake_wq,
    fp_sts_time,
    fp_sts_pow,
    fp_sts_peak,
    fp_present,
    fp_sts_weak,
    fp_ref_pow,
    fp_joint,
    fp_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_fp_regs.vh"

  localparam LANES = NPL_LANES;
  localparam CW = NPL_CIR_W;
  localparam WORD_W = 2 * CW;
  localparam ROW_W = NPL_TAP_W - 3;
  localparam POW_W = 2 * CW;
  localparam TIME_W = NPL_TAP_W + NPL_TICK_CHIP_LOG2 + 1;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire rrc_abort;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire sfd_fp_start;
  input wire sfd_fp_bank;
  input wire cir_fp_rvld;
  input wire [LANES*WORD_W-1:0] cir_fp_rdata;
  input wire [NPL_EXP_W-1:0] cir_exp_pre;
  input wire [NPL_EXP_W-1:0] cir_exp_sts;
  output wire fp_cir_rd;
  output wire fp_cir_bank;
  output wire [ROW_W-1:0] fp_cir_row;
  output wire fp_busy;
  output reg fp_done;
  output reg fp_bank;
  output reg [NPL_TAP_W-1:0] fp_tap;
  output reg [NPL_FRAC_W-1:0] fp_frac;
  output reg [NPL_TAP_W-1:0] fp_peak_tap;
  output reg [NPL_POW_W-1:0] fp_fp_pow;
  output reg [NPL_POW_W-1:0] fp_peak_pow;
  output reg [NPL_POW_W-1:0] fp_noise;
  output reg fp_mpath;
  output reg fp_nlos;
  output reg fp_rake_vld;
  output reg [4:0] fp_rake_n;
  output reg [NPL_RAKE_N*NPL_TAP_W-1:0] fp_rake_tap;
  output reg [NPL_RAKE_N*NPL_RAKE_W-1:0] fp_rake_wi;
  output reg [NPL_RAKE_N*NPL_RAKE_W-1:0] fp_rake_wq;
  output reg signed [TIME_W-1:0] fp_sts_time;
  output reg [NPL_POW_W-1:0] fp_sts_pow;
  output reg [NPL_POW_W-1:0] fp_sts_peak;
  output reg fp_present;
  output reg fp_sts_weak;
  output reg [NPL_POW_W-1:0] fp_ref_pow;
  output reg fp_joint;
  output wire [NPL_STS_BITS-1:0] fp_stat;

  // configuration
  // The bank exponents are not read, because every result is relative to taps of one bank.
  wire unused_inputs = &{1'b0, cfg, cir_exp_pre, cir_exp_sts, 1'b0};
  wire [NPL_TAP_W-1:0] cfg_noise_start = cfg[NPL_FP_NOISE_START_LSB+:NPL_FP_NOISE_START_W];
  wire [3:0] cfg_noise_log2 = cfg[NPL_FP_NOISE_LOG2_LSB+:NPL_FP_NOISE_LOG2_W];
  wire [7:0] cfg_win = cfg[NPL_FP_WIN_LSB+:NPL_FP_WIN_W];
  wire [7:0] cfg_present = cfg[NPL_FP_PRESENT_LSB+:NPL_FP_PRESENT_W];
  wire [7:0] cfg_nf = cfg[NPL_FP_NF_LSB+:NPL_FP_NF_W];
  wire [7:0] cfg_pf = cfg[NPL_FP_PF_LSB+:NPL_FP_PF_W];
  wire [7:0] cfg_nf_sts = cfg[NPL_FP_NF_STS_LSB+:NPL_FP_NF_STS_W];
  wire [7:0] cfg_pf_sts = cfg[NPL_FP_PF_STS_LSB+:NPL_FP_PF_STS_W];
  wire [7:0] cfg_mp_frac = cfg[NPL_FP_MP_FRAC_LSB+:NPL_FP_MP_FRAC_W];
  wire [4:0] cfg_mp_win = cfg[NPL_FP_MP_WIN_LSB+:NPL_FP_MP_WIN_W];
  wire [4:0] cfg_nlos_db = cfg[NPL_FP_NLOS_DB_LSB+:NPL_FP_NLOS_DB_W];
  wire [4:0] cfg_rake_n = cfg[NPL_FP_RAKE_N_LSB+:NPL_FP_RAKE_N_W];
  wire [7:0] cfg_nf_joint = cfg[NPL_FP_NF_JOINT_LSB+:NPL_FP_NF_JOINT_W];
  wire [4:0] cfg_fallback = cfg[NPL_FP_FALLBACK_LSB+:NPL_FP_FALLBACK_W];
  wire [5:0] cfg_rake_win = cfg[NPL_FP_RAKE_WIN_LSB+:NPL_FP_RAKE_WIN_W];

  // An abort ends a run as the soft reset does and wins over a start in the same cycle.
  wire stop = srst || rrc_abort;
  wire joint_start;
  wire joint_busy;
  wire joint_done;
  wire pre_start = sfd_fp_start && sfd_fp_bank == NPL_BANK_PRE && !joint_busy;
  wire pre_rd;
  wire [ROW_W-1:0] pre_row;
  wire pre_busy;
  wire pre_idle;
  wire pre_done;
  wire keep_vld;
  wire [NPL_TAP_W-1:0] keep_tap;
  wire [NPL_TAP_W-1:0] keep_peak_tap;
  wire [POW_W-1:0] keep_peak;
  wire [POW_W-1:0] keep_noise;
  wire [NPL_TAP_W-1:0] first_tap;
  wire [NPL_FRAC_W-1:0] first_frac;
  wire [POW_W-1:0] first_pow;
  wire [NPL_TAP_W-1:0] peak_tap;
  wire [POW_W-1:0] peak;
  wire [POW_W-1:0] noise;
  wire mpath;
  wire [4:0] rake_count;
  wire [NPL_RAKE_N*NPL_TAP_W-1:0] finger_tap_flat;
  wire [NPL_RAKE_N*WORD_W-1:0] finger_h_flat;
  wire [NPL_TAP_W-1:0] finger_tap[0:NPL_RAKE_N-1];
  wire [WORD_W-1:0] finger_h[0:NPL_RAKE_N-1];
  reg [15:0] cycles;

  // Reads issued before an abort still return, because the CIR unit stops only on a soft reset, and a run
  // started in the next cycle must not take them. They are counted and dropped.
  reg [2:0] reads_out;
  reg [2:0] reads_drop;
  wire [2:0] reads_next = reads_out + {2'd0, fp_cir_rd} - {2'd0, cir_fp_rvld};
  wire read_back = cir_fp_rvld && reads_drop == 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out  <= 3'd0;
      reads_drop <= 3'd0;
    end else if (srst) begin
      reads_out  <= 3'd0;
      reads_drop <= 3'd0;
    end else begin
      reads_out <= reads_next;
      if (rrc_abort) reads_drop <= reads_next;
      else if (cir_fp_rvld && reads_drop != 3'd0) reads_drop <= reads_drop - 1'b1;
    end
  end

  // run time, restarted by either run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= 16'd0;
    else if (!stop) begin
      if (fp_busy) cycles <= cycles + 1'b1;
      if (joint_start || (pre_idle && pre_start)) cycles <= 16'd0;
    end
  end

  // preamble run: peak, noise, leading edge, interpolation and rake
  npl_fp_pre #(
      .CIR_TAPS(CIR_TAPS)
  ) u_pre (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .start          (pre_start),
      .read_back      (read_back),
      .rdata          (cir_fp_rdata),
      .cfg_noise_start(cfg_noise_start),
      .cfg_noise_log2 (cfg_noise_log2),
      .cfg_win        (cfg_win),
      .cfg_nf         (cfg_nf),
      .cfg_pf         (cfg_pf),
      .cfg_mp_frac    (cfg_mp_frac),
      .cfg_mp_win     (cfg_mp_win),
      .cfg_rake_n     (cfg_rake_n),
      .cfg_rake_win   (cfg_rake_win),
      .rd             (pre_rd),
      .row            (pre_row),
      .busy           (pre_busy),
      .idle           (pre_idle),
      .done           (pre_done),
      .keep_vld       (keep_vld),
      .keep_tap       (keep_tap),
      .keep_peak_tap  (keep_peak_tap),
      .keep_peak      (keep_peak),
      .keep_noise     (keep_noise),
      .first_tap      (first_tap),
      .first_frac     (first_frac),
      .first_pow      (first_pow),
      .peak_tap       (peak_tap),
      .peak           (peak),
      .noise          (noise),
      .mpath          (mpath),
      .rake_count     (rake_count),
      .finger_tap_flat(finger_tap_flat),
      .finger_h_flat  (finger_h_flat)
  );

  genvar entry;
  generate
    for (entry = 0; entry < NPL_RAKE_N; entry = entry + 1) begin : g_finger
      assign finger_tap[entry] = finger_tap_flat[entry*NPL_TAP_W+:NPL_TAP_W];
      assign finger_h[entry]   = finger_h_flat[entry*WORD_W+:WORD_W];
    end
  endgenerate

  // weight scale from the strongest finger
  wire [CW-1:0] lead_i = finger_h[0][CW-1] ? ~finger_h[0][0+:CW] + 1'b1 : finger_h[0][0+:CW];
  wire [CW-1:0] lead_q = finger_h[0][WORD_W-1] ? ~finger_h[0][CW+:CW] + 1'b1 : finger_h[0][CW+:CW];
  wire [CW-1:0] lead = (lead_i > lead_q) ? lead_i : lead_q;
  reg [3:0] weight_shift;
  integer bit_index;

  always @(*) begin
    weight_shift = 4'd0;
    for (bit_index = NPL_RAKE_W - 1; bit_index < CW; bit_index = bit_index + 1) begin
      if (lead[bit_index]) weight_shift = bit_index[3:0] - (NPL_RAKE_W - 2);
    end
  end

  function [NPL_RAKE_W-1:0] weight;
    input [CW-1:0] value;
    input [3:0] amount;
    input negate;
    reg signed [CW:0] scaled;
    begin
      scaled = $signed({value[CW-1], value}) >>> amount;
      if (negate) scaled = -scaled;
      if (scaled > $signed(17'sd127)) weight = 8'sd127;
      else if (scaled < -$signed(17'sd127)) weight = -8'sd127;
      else weight = scaled[NPL_RAKE_W-1:0];
    end
  endfunction

  // power outputs on a common scale that fits the peak in 16 bits
  reg [4:0] pow_shift;
  always @(*) begin
    pow_shift = 5'd0;
    for (bit_index = NPL_POW_W; bit_index < POW_W; bit_index = bit_index + 1) begin
      if (peak[bit_index]) pow_shift = bit_index[4:0] - (NPL_POW_W - 1);
    end
  end

  wire [POW_W-1:0] first_scaled = first_pow >> pow_shift;
  wire [POW_W-1:0] peak_scaled = peak >> pow_shift;
  wire [POW_W-1:0] noise_scaled = noise >> pow_shift;

  // upper bits are zero by the scaling
  wire unused_bits = &{1'b0, first_scaled[POW_W-1:NPL_POW_W], peak_scaled[POW_W-1:NPL_POW_W],
                       noise_scaled[POW_W-1:NPL_POW_W]};
  wire [15:0] nlos_scale;
  npl_fp_db u_db (
      .db   (cfg_nlos_db),
      .scale(nlos_scale)
  );

  // STS run: joint first path of both banks and the inputs of the STS check
  assign joint_start = sfd_fp_start && sfd_fp_bank == NPL_BANK_STS && pre_idle && !joint_busy && !stop;
  wire joint_rd;
  wire joint_bank;
  wire [ROW_W-1:0] joint_row;
  wire [NPL_TAP_W-1:0] joint_tap;
  wire [NPL_FRAC_W-1:0] joint_frac;
  wire [POW_W-1:0] joint_fp_pow;
  wire [NPL_TAP_W-1:0] joint_peak_tap;
  wire [NPL_TAP_W-1:0] joint_sts_tap;
  wire signed [TIME_W-1:0] joint_sts_time;
  wire [POW_W-1:0] joint_sts_pow;
  wire [POW_W-1:0] joint_sts_peak;
  wire joint_present;
  wire joint_verifiable;
  wire [POW_W-1:0] joint_ref_pow;
  wire joint_used;
  wire [1:0] joint_shift;

  npl_fp_joint #(
      .CIR_TAPS(CIR_TAPS)
  ) u_joint (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .start          (joint_start),
      .cfg_noise_start(cfg_noise_start),
      .cfg_noise_log2 (cfg_noise_log2),
      .cfg_win        (cfg_win),
      .cfg_pf         (cfg_pf),
      .cfg_nf_sts     (cfg_nf_sts),
      .cfg_pf_sts     (cfg_pf_sts),
      .cfg_nf_joint   (cfg_nf_joint),
      .cfg_present    (cfg_present),
      .cfg_fallback   (cfg_fallback),
      .keep_vld       (keep_vld),
      .keep_tap       (keep_tap),
      .keep_peak_tap  (keep_peak_tap),
      .keep_peak      (keep_peak),
      .keep_noise     (keep_noise),
      .read_back      (read_back),
      .rdata          (cir_fp_rdata),
      .rd             (joint_rd),
      .rd_bank        (joint_bank),
      .rd_row         (joint_row),
      .busy           (joint_busy),
      .done           (joint_done),
      .res_tap        (joint_tap),
      .res_frac       (joint_frac),
      .res_fp_pow     (joint_fp_pow),
      .res_peak_tap   (joint_peak_tap),
      .res_sts_tap    (joint_sts_tap),
      .res_sts_time   (joint_sts_time),
      .res_sts_pow    (joint_sts_pow),
      .res_sts_peak   (joint_sts_peak),
      .res_present    (joint_present),
      .res_verifiable (joint_verifiable),
      .res_ref_pow    (joint_ref_pow),
      .res_joint      (joint_used),
      .res_shift      (joint_shift)
  );

  assign fp_busy     = pre_busy || joint_busy;
  assign fp_cir_rd   = pre_rd || joint_rd;
  assign fp_cir_bank = joint_busy ? joint_bank : NPL_BANK_PRE;
  assign fp_cir_row  = joint_busy ? joint_row : pre_row;

  // powers of each bank on a scale that fits its peak in 16 bits
  function [4:0] scale_shift;
    input [POW_W-1:0] value;
    integer position;
    begin
      scale_shift = 5'd0;
      for (position = NPL_POW_W; position < POW_W; position = position + 1) begin
        if (value[position]) scale_shift = position[4:0] - (NPL_POW_W - 1);
      end
    end
  endfunction

  wire [4:0] keep_shift = scale_shift(keep_peak);
  wire [4:0] sts_shift = scale_shift(joint_sts_peak);
  wire [POW_W-1:0] joint_fp_scaled = joint_fp_pow >> keep_shift;
  wire [POW_W-1:0] keep_peak_scaled = keep_peak >> keep_shift;
  wire [POW_W-1:0] keep_noise_scaled = keep_noise >> keep_shift;
  wire [POW_W-1:0] ref_pow_scaled = joint_ref_pow >> keep_shift;
  wire [POW_W-1:0] sts_pow_scaled = joint_sts_pow >> sts_shift;
  wire [POW_W-1:0] sts_peak_scaled = joint_sts_peak >> sts_shift;
  wire unused_scaled = &{1'b0, joint_fp_scaled[POW_W-1:NPL_POW_W], keep_peak_scaled[POW_W-1:NPL_POW_W],
                         keep_noise_scaled[POW_W-1:NPL_POW_W], sts_pow_scaled[POW_W-1:NPL_POW_W],
                         sts_peak_scaled[POW_W-1:NPL_POW_W], ref_pow_scaled[POW_W-1:NPL_POW_W], joint_peak_tap};

  integer finger;
  reg [15:0] runs;
  reg [NPL_TAP_W-1:0] st_sts_tap;
  reg [1:0] st_shift;
  reg st_joint;
  reg st_present;
  reg st_weak;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_done     <= 1'b0;
      fp_bank     <= NPL_BANK_PRE;
      fp_tap      <= {NPL_TAP_W{1'b0}};
      fp_frac     <= {NPL_FRAC_W{1'b0}};
      fp_peak_tap <= {NPL_TAP_W{1'b0}};
      fp_fp_pow   <= {NPL_POW_W{1'b0}};
      fp_peak_pow <= {NPL_POW_W{1'b0}};
      fp_noise    <= {NPL_POW_W{1'b0}};
      fp_mpath    <= 1'b0;
      fp_nlos     <= 1'b0;
      fp_rake_vld <= 1'b0;
      fp_rake_n   <= 5'd0;
      fp_rake_tap <= {NPL_RAKE_N * NPL_TAP_W{1'b0}};
      fp_rake_wi  <= {NPL_RAKE_N * NPL_RAKE_W{1'b0}};
      fp_rake_wq  <= {NPL_RAKE_N * NPL_RAKE_W{1'b0}};
      fp_sts_time <= {TIME_W{1'b0}};
      fp_sts_pow  <= {NPL_POW_W{1'b0}};
      fp_sts_peak <= {NPL_POW_W{1'b0}};
      fp_present  <= 1'b0;
      fp_sts_weak <= 1'b0;
      fp_ref_pow  <= {NPL_POW_W{1'b0}};
      fp_joint    <= 1'b0;
      st_sts_tap  <= {NPL_TAP_W{1'b0}};
      st_shift    <= 2'd0;
      st_joint    <= 1'b0;
      st_present  <= 1'b0;
      st_weak     <= 1'b0;
      runs        <= 16'd0;
    end else if (stop) begin
      fp_done     <= 1'b0;
      fp_rake_vld <= 1'b0;
    end else begin
      fp_done <= pre_done || joint_done;
      if (joint_done) begin
        runs        <= runs + 1'b1;
        fp_bank     <= NPL_BANK_STS;
        fp_tap      <= joint_tap;
        fp_frac     <= joint_frac;
        fp_peak_tap <= keep_peak_tap;
        fp_fp_pow   <= joint_fp_scaled[NPL_POW_W-1:0];
        fp_peak_pow <= keep_peak_scaled[NPL_POW_W-1:0];
        fp_noise    <= keep_noise_scaled[NPL_POW_W-1:0];
        fp_nlos     <= {joint_fp_pow, 16'd0} < keep_peak * nlos_scale;
        fp_sts_time <= joint_sts_time;
        fp_sts_pow  <= sts_pow_scaled[NPL_POW_W-1:0];
        fp_sts_peak <= sts_peak_scaled[NPL_POW_W-1:0];
        fp_present  <= joint_present;
        fp_sts_weak <= !joint_verifiable;
        fp_ref_pow  <= ref_pow_scaled[NPL_POW_W-1:0];
        fp_joint    <= joint_used;
        st_sts_tap  <= joint_sts_tap;
        st_shift    <= joint_shift;
        st_joint    <= joint_used;
        st_present  <= joint_present;
        st_weak     <= !joint_verifiable;
      end
      if (sfd_fp_start && pre_idle && sfd_fp_bank == NPL_BANK_PRE) fp_rake_vld <= 1'b0;
      if (pre_done) begin
        runs        <= runs + 1'b1;
        fp_bank     <= NPL_BANK_PRE;
        fp_joint    <= 1'b0;
        fp_tap      <= first_tap;
        fp_frac     <= first_frac;
        fp_peak_tap <= peak_tap;
        fp_fp_pow   <= first_scaled[NPL_POW_W-1:0];
        fp_peak_pow <= peak_scaled[NPL_POW_W-1:0];
        fp_noise    <= noise_scaled[NPL_POW_W-1:0];
        fp_mpath    <= mpath;
        fp_nlos     <= {first_pow, 16'd0} < peak * nlos_scale;
        begin
          fp_rake_vld <= 1'b1;
          fp_rake_n   <= rake_count;
          for (finger = 0; finger < NPL_RAKE_N; finger = finger + 1) begin
            if (finger < rake_count) begin
              fp_rake_tap[finger*NPL_TAP_W+:NPL_TAP_W] <= finger_tap[finger];
              fp_rake_wi[finger*NPL_RAKE_W+:NPL_RAKE_W] <= weight(
                  finger_h[finger][0+:CW], weight_shift, 1'b0
              );
              fp_rake_wq[finger*NPL_RAKE_W+:NPL_RAKE_W] <= weight(
                  finger_h[finger][CW+:CW], weight_shift, 1'b1
              );
            end else begin
              fp_rake_tap[finger*NPL_TAP_W+:NPL_TAP_W]  <= {NPL_TAP_W{1'b0}};
              fp_rake_wi[finger*NPL_RAKE_W+:NPL_RAKE_W] <= {NPL_RAKE_W{1'b0}};
              fp_rake_wq[finger*NPL_RAKE_W+:NPL_RAKE_W] <= {NPL_RAKE_W{1'b0}};
            end
          end
        end
      end
    end
  end

  assign fp_stat = {
    32'd0,
    runs,
    cycles,
    7'd0,
    st_weak,
    st_present,
    st_joint,
    st_shift,
    st_sts_tap,
    fp_peak_tap,
    7'd0,
    fp_rake_n,
    fp_nlos,
    fp_mpath,
    fp_bank,
    fp_frac,
    fp_tap
  };

endmodule
