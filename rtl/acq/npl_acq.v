module npl_acq #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    cfg,
    cfg_frm,
    hif_code_tbl,
    trk_vld,
    trk_i,
    trk_q,
    trk_tap,
    sfd_phase,
    sfd_mf_mode,
    sts_coef_vld,
    sts_coef,
    cir_d_vld,
    cir_d_i,
    cir_d_q,
    cir_d_tap,
    acq_mf_vld,
    acq_mf_i,
    acq_mf_q,
    acq_mf_tap,
    acq_seg_i,
    acq_seg_q,
    acq_det,
    acq_det_strong,
    acq_det_tap,
    acq_det_bin,
    acq_det_diff_i,
    acq_det_diff_q,
    acq_det_qsum_i,
    acq_det_qsum_q,
    acq_coef_take,
    acq_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_acq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  input wire [NPL_CODE_MAX*NPL_TERN_W-1:0] hif_code_tbl;
  input wire trk_vld;
  input wire [NPL_LANES*NPL_TRK_W-1:0] trk_i;
  input wire [NPL_LANES*NPL_TRK_W-1:0] trk_q;
  input wire [NPL_TAP_W-1:0] trk_tap;
  input wire [NPL_PH_W-1:0] sfd_phase;
  input wire [NPL_MF_MODE_W-1:0] sfd_mf_mode;
  input wire sts_coef_vld;
  input wire [NPL_STS_PULSES_MAX-1:0] sts_coef;
  input wire cir_d_vld;
  input wire [NPL_LANES*NPL_D_W-1:0] cir_d_i;
  input wire [NPL_LANES*NPL_D_W-1:0] cir_d_q;
  input wire [NPL_TAP_W-1:0] cir_d_tap;
  output wire acq_mf_vld;
  output wire [NPL_LANES*NPL_MF_W-1:0] acq_mf_i;
  output wire [NPL_LANES*NPL_MF_W-1:0] acq_mf_q;
  output wire [NPL_TAP_W-1:0] acq_mf_tap;
  output wire [2*NPL_LANES*NPL_MF_W-1:0] acq_seg_i;
  output wire [2*NPL_LANES*NPL_MF_W-1:0] acq_seg_q;
  output reg acq_det;
  output reg acq_det_strong;
  output reg [NPL_TAP_W-1:0] acq_det_tap;
  output reg [NPL_BIN_W-1:0] acq_det_bin;
  output reg [NPL_D_W-1:0] acq_det_diff_i;
  output reg [NPL_D_W-1:0] acq_det_diff_q;
  output reg [4*NPL_MF_W-1:0] acq_det_qsum_i;
  output reg [4*NPL_MF_W-1:0] acq_det_qsum_q;
  output wire acq_coef_take;
  output wire [NPL_STS_BITS-1:0] acq_stat;

  localparam QSW = NPL_ACQ_QSUM_W;

  integer j;

  // registers
  wire [NPL_ACQ_WIN_W-1:0] win_raw = cfg[NPL_ACQ_WIN_LSB+:NPL_ACQ_WIN_W];
  wire [2:0] win = (win_raw == 3'd0) ? 3'd1 : (win_raw > 3'd4) ? 3'd4 : win_raw;
  wire [NPL_ACQ_QSHIFT_W-1:0] qshift = cfg[NPL_ACQ_QSHIFT_LSB+:NPL_ACQ_QSHIFT_W];
  wire [NPL_ACQ_NMIN_W-1:0] nmin = cfg[NPL_ACQ_NMIN_LSB+:NPL_ACQ_NMIN_W];
  wire [NPL_ACQ_DTHR_W-1:0] dthr = cfg[NPL_ACQ_DTHR_LSB+:NPL_ACQ_DTHR_W];
  wire [NPL_ACQ_CTHR_W-1:0] cthr = cfg[NPL_ACQ_CTHR_LSB+:NPL_ACQ_CTHR_W];
  wire searching = (sfd_phase == NPL_PH_SEARCH);

  // coefficients and labels
  wire line_vld;
  wire [NPL_MF_MODE_W-1:0] line_mode;
  wire [NPL_TAP_W-1:0] line_tap;
  wire [NPL_TAP_W:0] line_period;
  wire [1:0] line_spacing;
  wire line_k31;
  wire line_long;
  wire [NPL_CODE_MAX*NPL_TERN_W-1:0] line_coef_new;
  wire [NPL_CODE_MAX*NPL_TERN_W-1:0] line_coef_old;
  wire [NPL_LANES-1:0] line_lane_old;
  wire coef_underrun;

  npl_acq_ctl #(
      .CIR_TAPS(CIR_TAPS)
  ) u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .cfg_frm      (cfg_frm),
      .hif_code_tbl (hif_code_tbl),
      .trk_vld      (trk_vld),
      .trk_tap      (trk_tap),
      .sfd_mf_mode  (sfd_mf_mode),
      .sts_coef_vld (sts_coef_vld),
      .sts_coef     (sts_coef),
      .line_vld     (line_vld),
      .line_mode    (line_mode),
      .line_tap     (line_tap),
      .line_period  (line_period),
      .line_spacing (line_spacing),
      .line_k31     (line_k31),
      .line_long    (line_long),
      .line_coef_new(line_coef_new),
      .line_coef_old(line_coef_old),
      .line_lane_old(line_lane_old),
      .coef_take    (acq_coef_take),
      .coef_underrun(coef_underrun)
  );

  // matched filter
  wire [4*NPL_LANES*QSW-1:0] quart_i;
  wire [4*NPL_LANES*QSW-1:0] quart_q;

  npl_acq_mf #(
      .CIR_TAPS(CIR_TAPS)
  ) u_mf (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .in_vld       (trk_vld),
      .in_i         (trk_i),
      .in_q         (trk_q),
      .line_vld     (line_vld),
      .line_tap     (line_tap),
      .line_spacing (line_spacing),
      .line_k31     (line_k31),
      .line_long    (line_long),
      .line_coef_new(line_coef_new),
      .line_coef_old(line_coef_old),
      .line_lane_old(line_lane_old),
      .mf_vld       (acq_mf_vld),
      .mf_tap       (acq_mf_tap),
      .mf_i         (acq_mf_i),
      .mf_q         (acq_mf_q),
      .seg_i        (acq_seg_i),
      .seg_q        (acq_seg_q),
      .quart_i      (quart_i),
      .quart_q      (quart_q)
  );

  reg [3*NPL_MF_MODE_W-1:0] mode_pipe;
  reg [3*(NPL_TAP_W+1)-1:0] shape_pipe;

  always @(posedge clk) begin
    mode_pipe  <= {mode_pipe[0+:2*NPL_MF_MODE_W], line_mode};
    shape_pipe <= {shape_pipe[0+:2*(NPL_TAP_W+1)], line_period};
  end

  wire [NPL_MF_MODE_W-1:0] out_mode = mode_pipe[2*NPL_MF_MODE_W+:NPL_MF_MODE_W];
  wire [NPL_TAP_W:0] out_period = shape_pipe[2*(NPL_TAP_W+1)+:NPL_TAP_W+1];
  wire pre_vld = acq_mf_vld && (out_mode == NPL_MF_PRE);

  // Code length and spacing come straight from the frame block for the search,
  // which only runs in preamble mode with a fixed frame format.
  wire [NPL_FRM_K_W-1:0] code_len = cfg_frm[NPL_FRM_K_LSB+:NPL_FRM_K_W];
  wire [NPL_FRM_LLOG2_W-1:0] spacing_log2 = cfg_frm[NPL_FRM_LLOG2_LSB+:NPL_FRM_LLOG2_W];
  wire [NPL_TAP_W:0] sym_len = {4'd0, code_len} << spacing_log2;
  wire long_code = (sym_len >= 11'd512);

  // A segment with fewer pulses takes a smaller shift: one bit less for a half code of the
  // length-127 code, two less for the length-31 code in either form.
  wire [1:0] shift_cut = ~code_len[NPL_FRM_K_W-1] ? 2'd2 : {1'b0, long_code};
  wire [NPL_ACQ_QSHIFT_W-1:0] qshift_seg = (qshift > {2'b00, shift_cut}) ? qshift - {2'b00, shift_cut} :
                                           {NPL_ACQ_QSHIFT_W{1'b0}};

  // stage one
  wire cand_vld;
  wire [NPL_TAP_W-1:0] cand_tap;
  wire [NPL_D_W-1:0] cand_i;
  wire [NPL_D_W-1:0] cand_q;
  wire sect_vld;
  wire [NPL_TAP_W-1:0] sect_tap;
  wire [NPL_LANES*NPL_ACQ_SECT_W-1:0] sect;

  npl_acq_win u_win (
      .clk     (clk),
      .rst_n   (rst_n),
      .srst    (srst),
      .enable  (searching),
      .win     (win),
      .cthr    (cthr),
      .period  (sym_len),
      .d_vld   (cir_d_vld),
      .d_i     (cir_d_i),
      .d_q     (cir_d_q),
      .d_tap   (cir_d_tap),
      .cand_vld(cand_vld),
      .cand_tap(cand_tap),
      .cand_i  (cand_i),
      .cand_q  (cand_q),
      .sect_vld(sect_vld),
      .sect_tap(sect_tap),
      .sect    (sect)
  );

  // Symbols up to P = 508 are stored derotated, three cycles after the matched filter.
  // The half codes of P = 992 and 1016 keep the plain sums.
  wire turned_vld;
  wire [NPL_TAP_W-1:0] turned_tap;
  wire [NPL_LANES*NPL_MF_W-1:0] turned_i;
  wire [NPL_LANES*NPL_MF_W-1:0] turned_q;

  npl_acq_derot u_derot (
      .clk     (clk),
      .rst_n   (rst_n),
      .srst    (srst),
      .enable  (searching),
      .rotate  (!long_code),
      .period  (sym_len),
      .sect_vld(sect_vld),
      .sect_tap(sect_tap),
      .sect    (sect),
      .in_vld  (pre_vld),
      .in_tap  (acq_mf_tap),
      .quart_i (quart_i),
      .quart_q (quart_q),
      .out_vld (turned_vld),
      .out_tap (turned_tap),
      .out_i   (turned_i),
      .out_q   (turned_q)
  );

  reg [2*NPL_LANES*NPL_MF_W-1:0] store_i;
  reg [2*NPL_LANES*NPL_MF_W-1:0] store_q;

  always @* begin
    store_i = acq_seg_i;
    store_q = acq_seg_q;
    if (!long_code) begin
      for (j = 0; j < NPL_LANES; j = j + 1) begin
        store_i[2*j*NPL_MF_W+:2*NPL_MF_W] = {{NPL_MF_W{1'b0}}, turned_i[j*NPL_MF_W+:NPL_MF_W]};
        store_q[2*j*NPL_MF_W+:2*NPL_MF_W] = {{NPL_MF_W{1'b0}}, turned_q[j*NPL_MF_W+:NPL_MF_W]};
      end
    end
  end

  wire store_vld = long_code ? pre_vld : turned_vld;
  wire [NPL_TAP_W-1:0] store_tap = long_code ? acq_mf_tap : turned_tap;

  // history
  wire rd_req;
  wire [NPL_ACQ_ROW_AW-1:0] rd_addr;
  wire rd_gnt;
  wire rd_vld;
  wire [NPL_ACQ_ROW_W-1:0] rd_data;
  wire [3:0] wr_slot;
  wire [4:0] nsym;
  wire [NPL_ACQ_NF_W-1:0] nf_sum;
  wire [NPL_ACQ_NF_W+3:0] nf_hist;
  wire [NPL_ACQ_NF_W:0] nf_two;

  npl_acq_hist u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .enable   (searching),
      .period   (sym_len),
      .long_code(long_code),
      .qshift   (qshift_seg),
      .seg_vld  (store_vld),
      .seg_tap  (store_tap),
      .seg_i    (store_i),
      .seg_q    (store_q),
      .rd_req   (rd_req),
      .rd_addr  (rd_addr),
      .rd_gnt   (rd_gnt),
      .rd_vld   (rd_vld),
      .rd_data  (rd_data),
      .wr_slot  (wr_slot),
      .nsym     (nsym),
      .nf_sum   (nf_sum),
      .nf_hist  (nf_hist),
      .nf_two   (nf_two)
  );

  // stage two
  wire found;
  wire found_strong;
  wire [NPL_TAP_W-1:0] found_tap;
  wire [NPL_BIN_W-1:0] found_bin;
  wire [NPL_D_W-1:0] found_i;
  wire [NPL_D_W-1:0] found_q;
  wire eval_done;
  wire [NPL_ACQ_EN_W-1:0] best_energy;

  npl_acq_eval u_eval (
      .clk        (clk),
      .rst_n      (rst_n),
      .srst       (srst),
      .enable     (searching),
      .period     (sym_len),
      .long_code  (long_code),
      .short_code (~code_len[NPL_FRM_K_W-1]),
      .win        (win),
      .nmin       (nmin),
      .dthr       (dthr),
      .cand_vld   (cand_vld),
      .cand_tap   (cand_tap),
      .cand_i     (cand_i),
      .cand_q     (cand_q),
      .rd_req     (rd_req),
      .rd_addr    (rd_addr),
      .rd_gnt     (rd_gnt),
      .rd_vld     (rd_vld),
      .rd_data    (rd_data),
      .wr_slot    (wr_slot),
      .nsym       (nsym),
      .nf_hist    (nf_hist),
      .nf_two     (nf_two),
      .found      (found),
      .found_strong(found_strong),
      .found_tap  (found_tap),
      .found_bin  (found_bin),
      .found_i    (found_i),
      .found_q    (found_q),
      .eval_done  (eval_done),
      .best_energy(best_energy)
  );

  // The quarter sums are taken on the next pass of the winning window, so
  // acq_det follows the decision by up to one symbol.
  reg                     cap_arm;
  reg                     cap_strong;
  reg     [NPL_TAP_W-1:0] cap_tap;
  reg     [NPL_BIN_W-1:0] cap_bin;
  reg     [  NPL_D_W-1:0] cap_i;
  reg     [  NPL_D_W-1:0] cap_q;
  reg     [NPL_LANES-1:0] in_win;
  reg     [NPL_LANES-1:0] is_first;
  reg     [NPL_LANES-1:0] is_last;
  reg     [NPL_TAP_W+1:0] offset;

  always @* begin
    for (j = 0; j < NPL_LANES; j = j + 1) begin
      offset = {2'b00, acq_mf_tap} + j[NPL_TAP_W+1:0] - {2'b00, cap_tap};
      if (offset[NPL_TAP_W+1]) offset = offset + out_period;
      else if (offset >= {1'b0, out_period}) offset = offset - out_period;
      in_win[j]   = (offset < {9'd0, win});
      is_first[j] = (offset == 0);
      is_last[j]  = (offset == {9'd0, win} - 12'd1);
    end
  end

  reg                           q1_vld;
  reg     [      NPL_LANES-1:0] q1_in;
  reg                           q1_first;
  reg                           q1_last;
  reg     [4*NPL_LANES*QSW-1:0] q1_i;
  reg     [4*NPL_LANES*QSW-1:0] q1_q;
  reg                           q2_vld;
  reg                           q2_first;
  reg                           q2_last;
  reg     [     4*NPL_MF_W-1:0] q2_i;
  reg     [     4*NPL_MF_W-1:0] q2_q;
  reg     [     4*NPL_MF_W-1:0] lane_sum_i;
  reg     [     4*NPL_MF_W-1:0] lane_sum_q;
  integer                       k;

  always @* begin
    lane_sum_i = {4 * NPL_MF_W{1'b0}};
    lane_sum_q = {4 * NPL_MF_W{1'b0}};
    for (k = 0; k < 4; k = k + 1) begin
      for (j = 0; j < NPL_LANES; j = j + 1) begin
        if (q1_in[j]) begin
          lane_sum_i[k*NPL_MF_W+:NPL_MF_W] = lane_sum_i[k*NPL_MF_W+:NPL_MF_W] +
              {{(NPL_MF_W - QSW) {q1_i[(4*j+k)*QSW+QSW-1]}}, q1_i[(4*j+k)*QSW+:QSW]};
          lane_sum_q[k*NPL_MF_W+:NPL_MF_W] = lane_sum_q[k*NPL_MF_W+:NPL_MF_W] +
              {{(NPL_MF_W - QSW) {q1_q[(4*j+k)*QSW+QSW-1]}}, q1_q[(4*j+k)*QSW+:QSW]};
        end
      end
    end
  end

  always @(posedge clk) begin
    q1_in <= in_win;
    q1_i  <= quart_i;
    q1_q  <= quart_q;
    q2_i  <= lane_sum_i;
    q2_q  <= lane_sum_q;
  end

  reg cap_started;
  reg [4*NPL_MF_W-1:0] acc_i;
  reg [4*NPL_MF_W-1:0] acc_q;
  reg [4*NPL_MF_W-1:0] acc_next_i;
  reg [4*NPL_MF_W-1:0] acc_next_q;

  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      acc_next_i[k*NPL_MF_W+:NPL_MF_W] = (q2_first ? {NPL_MF_W{1'b0}} : acc_i[k*NPL_MF_W+:NPL_MF_W]) +
                                         q2_i[k*NPL_MF_W+:NPL_MF_W];
      acc_next_q[k*NPL_MF_W+:NPL_MF_W] = (q2_first ? {NPL_MF_W{1'b0}} : acc_q[k*NPL_MF_W+:NPL_MF_W]) +
                                         q2_q[k*NPL_MF_W+:NPL_MF_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_arm <= 1'b0;
      cap_started <= 1'b0;
      q1_vld <= 1'b0;
      q1_first <= 1'b0;
      q1_last <= 1'b0;
      q2_vld <= 1'b0;
      q2_first <= 1'b0;
      q2_last <= 1'b0;
      acq_det <= 1'b0;
    end else if (srst || !searching) begin
      cap_arm <= 1'b0;
      cap_started <= 1'b0;
      q1_vld <= 1'b0;
      q1_first <= 1'b0;
      q1_last <= 1'b0;
      q2_vld <= 1'b0;
      q2_first <= 1'b0;
      q2_last <= 1'b0;
      acq_det <= 1'b0;
    end else begin
      q1_vld   <= pre_vld && cap_arm;
      q1_first <= |is_first;
      q1_last  <= |is_last;
      q2_vld   <= q1_vld;
      q2_first <= q1_vld && q1_first;
      q2_last  <= q1_vld && q1_last;
      acq_det  <= 1'b0;
      if (found && !cap_arm) begin
        cap_arm <= 1'b1;
        cap_started <= 1'b0;
      end else if (q2_vld && (q2_first || cap_started)) begin
        cap_started <= 1'b1;
        if (q2_last) begin
          cap_arm <= 1'b0;
          cap_started <= 1'b0;
          acq_det <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (found && !cap_arm) begin
      cap_strong <= found_strong;
      cap_tap <= found_tap;
      cap_bin <= found_bin;
      cap_i   <= found_i;
      cap_q   <= found_q;
    end
    if (q2_vld && (q2_first || cap_started)) begin
      acc_i <= acc_next_i;
      acc_q <= acc_next_q;
    end
    if (q2_vld && (q2_first || cap_started) && q2_last) begin
      acq_det_strong <= cap_strong;
      acq_det_tap <= cap_tap;
      acq_det_bin <= cap_bin;
      acq_det_diff_i <= cap_i;
      acq_det_diff_q <= cap_q;
      acq_det_qsum_i <= acc_next_i;
      acq_det_qsum_q <= acc_next_q;
    end
  end

  // status

  // A take without coefficients is late only if the receive goes on. A key error or ZEROIZE
  // withdraws the coefficients of an operation that is ending up to two cycles before the
  // matched filter leaves STS mode, so the flag waits that long for the mode to turn off.
  localparam LATE_WAIT = 3;
  reg [15:0] eval_count;
  reg [LATE_WAIT-1:0] late_pending;
  reg underrun_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_count <= 16'd0;
      late_pending <= {LATE_WAIT{1'b0}};
      underrun_seen <= 1'b0;
    end else if (srst) begin
      eval_count <= 16'd0;
      late_pending <= {LATE_WAIT{1'b0}};
      underrun_seen <= 1'b0;
    end else begin
      if (eval_done) eval_count <= eval_count + 1'b1;
      if (sfd_mf_mode == NPL_MF_OFF) late_pending <= {LATE_WAIT{1'b0}};
      else late_pending <= {late_pending[LATE_WAIT-2:0], coef_underrun};
      if (late_pending[LATE_WAIT-1]) underrun_seen <= 1'b1;
    end
  end

  assign acq_stat = {
    underrun_seen,
    15'd0,
    eval_count,
    {(32 - NPL_ACQ_NF_W) {1'b0}},
    nf_sum,
    best_energy[NPL_ACQ_EN_W-1-:32],
    3'd0,
    nsym,
    3'd0,
    acq_det_bin,
    6'd0,
    acq_det_tap
  };

endmodule
