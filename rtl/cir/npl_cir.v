module npl_cir #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    cfg,
    cfg_frm,
    sfd_phase,
    acq_mf_vld,
    acq_mf_i,
    acq_mf_q,
    acq_mf_tap,
    acq_seg_i,
    acq_seg_q,
    sfd_commit_vld,
    sfd_commit,
    fp_cir_rd,
    fp_cir_bank,
    fp_cir_row,
    fp_busy,
    hif_cir_rd,
    hif_cir_bank,
    hif_cir_tap,
    cir_d_vld,
    cir_d_i,
    cir_d_q,
    cir_d_tap,
    cir_fp_rvld,
    cir_fp_rdata,
    cir_hif_rvld,
    cir_hif_rdata,
    cir_busy,
    cir_exp_pre,
    cir_exp_sts,
    cir_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_cir_regs.vh"

  localparam LANES = NPL_LANES;
  localparam CW = NPL_CIR_W;
  localparam WORD_W = 2 * CW;
  localparam BLOCK_W = 4 * WORD_W;
  localparam ROWS = CIR_TAPS / 8;
  localparam RADDR_W = $clog2(ROWS);
  localparam BLK_W = NPL_TAP_W - 2;
  localparam TAIL_TAPS = 48;
  localparam TB_W = 4;
  localparam SEG_LONG = 508;

  localparam [1:0] MODE_SEARCH = 2'd1;
  localparam [1:0] MODE_STS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  input wire [NPL_PH_W-1:0] sfd_phase;
  input wire acq_mf_vld;
  input wire [LANES*NPL_MF_W-1:0] acq_mf_i;
  input wire [LANES*NPL_MF_W-1:0] acq_mf_q;
  input wire [NPL_TAP_W-1:0] acq_mf_tap;
  input wire [2*LANES*NPL_MF_W-1:0] acq_seg_i;
  input wire [2*LANES*NPL_MF_W-1:0] acq_seg_q;
  input wire sfd_commit_vld;
  input wire sfd_commit;
  input wire fp_cir_rd;
  input wire fp_cir_bank;
  input wire [NPL_TAP_W-4:0] fp_cir_row;
  input wire fp_busy;
  input wire hif_cir_rd;
  input wire hif_cir_bank;
  input wire [NPL_TAP_W-1:0] hif_cir_tap;
  output reg cir_d_vld;
  output reg [LANES*NPL_D_W-1:0] cir_d_i;
  output reg [LANES*NPL_D_W-1:0] cir_d_q;
  output reg [NPL_TAP_W-1:0] cir_d_tap;
  output wire cir_fp_rvld;
  output wire [LANES*WORD_W-1:0] cir_fp_rdata;
  output wire cir_hif_rvld;
  output wire [31:0] cir_hif_rdata;
  output wire [1:0] cir_busy;
  output wire [NPL_EXP_W-1:0] cir_exp_pre;
  output wire [NPL_EXP_W-1:0] cir_exp_sts;
  output wire [NPL_STS_BITS-1:0] cir_stat;

  // configuration, with the fields this unit does not read gathered for lint
  wire unused_cfg = &{1'b0, cfg, cfg_frm, 1'b0};
  wire [NPL_CIR_LEAK_W-1:0] cfg_leak = cfg[NPL_CIR_LEAK_LSB+:NPL_CIR_LEAK_W];
  wire [NPL_CIR_SEG_SHIFT_W-1:0] cfg_seg_shift = cfg[NPL_CIR_SEG_SHIFT_LSB+:NPL_CIR_SEG_SHIFT_W];
  wire [NPL_CIR_PROD_SHIFT_W-1:0] cfg_prod_shift = cfg[NPL_CIR_PROD_SHIFT_LSB+:NPL_CIR_PROD_SHIFT_W];
  wire [NPL_FRM_K_W-1:0] frm_k = cfg_frm[NPL_FRM_K_LSB+:NPL_FRM_K_W];
  wire [NPL_FRM_LLOG2_W-1:0] frm_llog2 = cfg_frm[NPL_FRM_LLOG2_LSB+:NPL_FRM_LLOG2_W];
  wire [NPL_FRM_NSTS_W-1:0] frm_nsts = cfg_frm[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W];

  reg [NPL_TAP_W:0] sym_len;
  reg two_seg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_len <= 11'd508;
      two_seg <= 1'b0;
    end else begin
      sym_len <= {4'd0, frm_k} << frm_llog2;
      two_seg <= ({4'd0, frm_k} << frm_llog2) > SEG_LONG;
    end
  end

  // input registers
  reg vld_s0;
  reg [NPL_TAP_W-1:0] tap_s0;
  reg [NPL_PH_W-1:0] phase_s0;
  reg [NPL_PH_W-1:0] phase_prev;
  reg commit_vld_s0;
  reg commit_s0;
  reg [LANES*NPL_MF_W-1:0] mf_i_s0;
  reg [LANES*NPL_MF_W-1:0] mf_q_s0;
  reg [2*LANES*NPL_MF_W-1:0] seg_i_s0;
  reg [2*LANES*NPL_MF_W-1:0] seg_q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s0        <= 1'b0;
      tap_s0        <= {NPL_TAP_W{1'b0}};
      phase_s0      <= NPL_PH_IDLE;
      phase_prev    <= NPL_PH_IDLE;
      commit_vld_s0 <= 1'b0;
      commit_s0     <= 1'b0;
    end else if (srst) begin
      vld_s0        <= 1'b0;
      phase_s0      <= NPL_PH_IDLE;
      phase_prev    <= NPL_PH_IDLE;
      commit_vld_s0 <= 1'b0;
    end else begin
      vld_s0        <= acq_mf_vld;
      tap_s0        <= acq_mf_tap;
      phase_s0      <= sfd_phase;
      phase_prev    <= phase_s0;
      commit_vld_s0 <= sfd_commit_vld;
      commit_s0     <= sfd_commit;
    end
  end

  always @(posedge clk) begin
    mf_i_s0  <= acq_mf_i;
    mf_q_s0  <= acq_mf_q;
    seg_i_s0 <= acq_seg_i;
    seg_q_s0 <= acq_seg_q;
  end

  // The matched filter gives the first STS word four cycles after the phase changes, and at P = 124 a
  // preamble tap 0 can come in those cycles, so the geometry and the STS passes follow the word's phase.
  localparam STS_DELAY = 4;
  reg [STS_DELAY-1:0] sts_line;
  wire sts_phase = (phase_s0 == NPL_PH_STS) || (phase_s0 == NPL_PH_GAP);
  wire in_sts_phase = sts_line[STS_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sts_line <= {STS_DELAY{1'b0}};
    else if (srst) sts_line <= {STS_DELAY{1'b0}};
    else sts_line <= {sts_line[STS_DELAY-2:0], sts_phase};
  end

  // beat geometry
  wire [NPL_TAP_W:0] mode_len = in_sts_phase ? CIR_TAPS[NPL_TAP_W:0] : sym_len;
  wire [NPL_TAP_W:0] tap_ext = {1'b0, tap_s0};
  wire [BLK_W-1:0] blk0 = tap_s0[NPL_TAP_W-1:2];
  wire wrap1 = (tap_ext + 11'd4) == mode_len;
  wire [BLK_W-1:0] blk1 = wrap1 ? {BLK_W{1'b0}} : blk0 + 1'b1;
  wire start0 = vld_s0 && (tap_s0 == {NPL_TAP_W{1'b0}});
  wire start1 = vld_s0 && wrap1;
  wire end0 = vld_s0 && wrap1;
  wire end1 = vld_s0 && ((tap_ext + 11'd8) == mode_len);
  wire [NPL_TAP_W:0] tail_start = mode_len - TAIL_TAPS[NPL_TAP_W:0];
  wire [BLK_W:0] tail_blk = tail_start[NPL_TAP_W:2];

  // pass and bank state
  wire phase_search = phase_s0 == NPL_PH_SEARCH;
  wire phase_accum = phase_s0 == NPL_PH_ACCUM;
  wire run_search = phase_search && (phase_prev != NPL_PH_SEARCH);
  wire run_accum = phase_accum && (phase_prev != NPL_PH_ACCUM);
  wire run_sts = sts_phase && !((phase_prev == NPL_PH_STS) || (phase_prev == NPL_PH_GAP));
  wire [1:0] grp_act;
  wire [3:0] grp_mode_bus;
  wire [1:0] grp_first;
  wire [1:0] grp_shift;
  wire [2*NPL_EXP_W-1:0] grp_exp_bus;
  wire [1:0] grp_copy;
  wire [1:0] grp_commit;
  wire [1:0] rd_copy;
  wire [1:0] rd_copy_n;
  wire [NPL_EXP_W-1:0] exp_pre;
  wire [NPL_EXP_W-1:0] exp_sts;
  wire [7:0] count_pre;
  wire [7:0] count_sts;
  wire [NPL_TAP_W:0] len_pre;
  wire [NPL_TAP_W:0] len_sts;
  wire [1:0] half_hit;
  wire [1:0] grp_mode[0:1];
  wire [NPL_EXP_W-1:0] grp_exp[0:1];
  assign grp_mode[0] = grp_mode_bus[1:0];
  assign grp_mode[1] = grp_mode_bus[3:2];
  assign grp_exp[0]  = grp_exp_bus[0+:NPL_EXP_W];
  assign grp_exp[1]  = grp_exp_bus[NPL_EXP_W+:NPL_EXP_W];

  npl_cir_ctl #(
      .CIR_TAPS(CIR_TAPS),
      .EXP_W   (NPL_EXP_W),
      .LEN_W   (NPL_TAP_W + 1),
      .NSTS_W  (NPL_FRM_NSTS_W)
  ) u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .vld_s0       (vld_s0),
      .start0       (start0),
      .start1       (start1),
      .end0         (end0),
      .end1         (end1),
      .phase_search (phase_search),
      .phase_accum  (phase_accum),
      .in_sts_phase (in_sts_phase),
      .run_search   (run_search),
      .run_accum    (run_accum),
      .run_sts      (run_sts),
      .commit_vld_s0(commit_vld_s0),
      .commit_s0    (commit_s0),
      .nsts         (frm_nsts),
      .sym_len      (sym_len),
      .half_hit     (half_hit),
      .grp_act      (grp_act),
      .grp_mode     (grp_mode_bus),
      .grp_first    (grp_first),
      .grp_shift    (grp_shift),
      .grp_exp      (grp_exp_bus),
      .grp_copy     (grp_copy),
      .grp_commit   (grp_commit),
      .rd_copy      (rd_copy),
      .rd_copy_n    (rd_copy_n),
      .exp_pre      (exp_pre),
      .exp_sts      (exp_sts),
      .count_pre    (count_pre),
      .count_sts    (count_sts),
      .len_pre      (len_pre),
      .len_sts      (len_sts)
  );

  // lane half and accumulate flags, collected from the lanes
  wire [LANES-1:0] lane_half;
  wire [LANES-1:0] lane_acc_sat;
  wire [LANES-1:0] lane_d_sat;
  wire [1:0] grp_bank_s4;
  wire [1:0] grp_act_s4;
  integer g;

  assign half_hit[0] = (grp_act_s4[0] && !grp_bank_s4[0] && |lane_half[3:0]) ||
                       (grp_act_s4[1] && !grp_bank_s4[1] && |lane_half[7:4]);
  assign half_hit[1] = (grp_act_s4[0] && grp_bank_s4[0] && |lane_half[3:0]) ||
                       (grp_act_s4[1] && grp_bank_s4[1] && |lane_half[7:4]);

  // stage 1: per group control and lane inputs
  reg [1:0] act_s1;
  reg [1:0] search_s1;
  reg [1:0] bank_s1;
  reg [1:0] first_s1;
  reg [1:0] shift_s1;
  reg [NPL_EXP_W-1:0] exp_s1[0:1];
  reg [1:0] copy_s1;
  reg [1:0] commit_s1;
  reg [1:0] tail_s1;
  reg [1:0] half_s1;
  reg [RADDR_W-1:0] row_s1[0:1];
  reg [TB_W-1:0] tb_s1[0:1];
  reg [NPL_TAP_W-1:0] tap_s1;
  reg two_seg_s1;
  reg [LANES*NPL_MF_W-1:0] mf_i_s1;
  reg [LANES*NPL_MF_W-1:0] mf_q_s1;
  reg [LANES*CW-1:0] y0_i_s1;
  reg [LANES*CW-1:0] y0_q_s1;
  reg [LANES*CW-1:0] y1_i_s1;
  reg [LANES*CW-1:0] y1_q_s1;

  function [CW-1:0] seg_scale;
    input [NPL_MF_W-1:0] value;
    input [NPL_CIR_SEG_SHIFT_W-1:0] amount;
    reg signed [NPL_MF_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> amount;
      if (shifted > $signed({{(NPL_MF_W - CW + 1) {1'b0}}, {(CW - 1) {1'b1}}}))
        seg_scale = {1'b0, {(CW - 1) {1'b1}}};
      else if (shifted < -$signed({{(NPL_MF_W - CW) {1'b0}}, 1'b1, {(CW - 1) {1'b0}}}))
        seg_scale = {1'b1, {(CW - 1) {1'b0}}};
      else seg_scale = shifted[CW-1:0];
    end
  endfunction

  wire [BLK_W-1:0] grp_blk[0:1];
  assign grp_blk[0] = blk0;
  assign grp_blk[1] = blk1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s1 <= 2'b00;
    end else if (srst) begin
      act_s1 <= 2'b00;
    end else begin
      act_s1 <= grp_act;
    end
  end

  integer lane;
  always @(posedge clk) begin
    tap_s1     <= tap_s0;
    two_seg_s1 <= two_seg;
    for (g = 0; g < 2; g = g + 1) begin
      search_s1[g] <= grp_mode[g] == MODE_SEARCH;
      bank_s1[g]   <= grp_mode[g] == MODE_STS;
      first_s1[g]  <= grp_first[g];
      shift_s1[g]  <= grp_shift[g];
      exp_s1[g]    <= grp_exp[g];
      copy_s1[g]   <= grp_copy[g];
      commit_s1[g] <= grp_commit[g];
      tail_s1[g]   <= {1'b0, grp_blk[g]} >= tail_blk;
      half_s1[g]   <= grp_blk[g][0];
      row_s1[g]    <= grp_blk[g][RADDR_W:1];
      tb_s1[g]     <= grp_blk[g][TB_W-1:0] - tail_blk[TB_W-1:0];
    end
    mf_i_s1 <= mf_i_s0;
    mf_q_s1 <= mf_q_s0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      y0_i_s1[lane*CW+:CW] <= seg_scale(seg_i_s0[(2*lane)*NPL_MF_W+:NPL_MF_W], cfg_seg_shift);
      y0_q_s1[lane*CW+:CW] <= seg_scale(seg_q_s0[(2*lane)*NPL_MF_W+:NPL_MF_W], cfg_seg_shift);
      y1_i_s1[lane*CW+:CW] <= seg_scale(seg_i_s0[(2*lane+1)*NPL_MF_W+:NPL_MF_W], cfg_seg_shift);
      y1_q_s1[lane*CW+:CW] <= seg_scale(seg_q_s0[(2*lane+1)*NPL_MF_W+:NPL_MF_W], cfg_seg_shift);
    end
  end

  // write stage signals from stage 6
  wire [1:0] act_s6;
  wire [1:0] search_s6;
  wire [1:0] bank_s6;
  wire [1:0] copy_s6;
  wire [1:0] commit_s6;
  wire [1:0] tail_s6;
  wire [1:0] half_s6;
  wire [2*RADDR_W-1:0] row_s6;
  wire [2*TB_W-1:0] tb_s6;
  wire [NPL_TAP_W-1:0] tap_s6;
  wire [1:0] acc_busy;
  wire [LANES*CW-1:0] res_i_s6;
  wire [LANES*CW-1:0] res_q_s6;
  wire [LANES*CW-1:0] segw_i_s6;
  wire [LANES*CW-1:0] segw_q_s6;

  function [BLOCK_W-1:0] pack_block;
    input [4*CW-1:0] part_i;
    input [4*CW-1:0] part_q;
    integer k;
    begin
      for (k = 0; k < 4; k = k + 1)
      pack_block[k*WORD_W+:WORD_W] = {part_q[k*CW+:CW], part_i[k*CW+:CW]};
    end
  endfunction

  wire [BLOCK_W-1:0] wr_res[0:1];
  wire [BLOCK_W-1:0] wr_seg[0:1];
  assign wr_res[0] = pack_block(res_i_s6[0+:4*CW], res_q_s6[0+:4*CW]);
  assign wr_res[1] = pack_block(res_i_s6[4*CW+:4*CW], res_q_s6[4*CW+:4*CW]);
  assign wr_seg[0] = pack_block(segw_i_s6[0+:4*CW], segw_q_s6[0+:4*CW]);
  assign wr_seg[1] = pack_block(segw_i_s6[4*CW+:4*CW], segw_q_s6[4*CW+:4*CW]);

  // memories, tail registers and read ports
  wire [8*BLOCK_W-1:0] ram_rdata_bus;
  wire [2*BLOCK_W-1:0] tail_a_bus;
  wire [2*BLOCK_W-1:0] tail_b_bus;
  wire [BLOCK_W-1:0] ram_rdata[0:7];
  genvar macro_g;
  generate
    for (macro_g = 0; macro_g < 8; macro_g = macro_g + 1) begin : g_rdata
      assign ram_rdata[macro_g] = ram_rdata_bus[macro_g*BLOCK_W+:BLOCK_W];
    end
  endgenerate

  npl_cir_mem #(
      .CIR_TAPS(CIR_TAPS)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .fp_cir_rd    (fp_cir_rd),
      .fp_cir_bank  (fp_cir_bank),
      .fp_cir_row   (fp_cir_row),
      .hif_cir_rd   (hif_cir_rd),
      .hif_cir_bank (hif_cir_bank),
      .hif_cir_tap  (hif_cir_tap),
      .acc_busy     (acc_busy),
      .rd_copy      (rd_copy),
      .len_pre      (len_pre),
      .len_sts      (len_sts),
      .act_s1       (act_s1),
      .search_s1    (search_s1),
      .bank_s1      (bank_s1),
      .first_s1     (first_s1),
      .copy_s1      (copy_s1),
      .tail_s1      (tail_s1),
      .half_s1      (half_s1),
      .row_s1       ({row_s1[1], row_s1[0]}),
      .tb_s1        ({tb_s1[1], tb_s1[0]}),
      .act_s6       (act_s6),
      .search_s6    (search_s6),
      .bank_s6      (bank_s6),
      .copy_s6      (copy_s6),
      .commit_s6    (commit_s6),
      .tail_s6      (tail_s6),
      .half_s6      (half_s6),
      .row_s6       (row_s6),
      .tb_s6        (tb_s6),
      .wr_res       ({wr_res[1], wr_res[0]}),
      .wr_seg       ({wr_seg[1], wr_seg[0]}),
      .ram_rdata    (ram_rdata_bus),
      .tail_a_s2    (tail_a_bus),
      .tail_b_s2    (tail_b_bus),
      .cir_fp_rvld  (cir_fp_rvld),
      .cir_fp_rdata (cir_fp_rdata),
      .cir_hif_rvld (cir_hif_rvld),
      .cir_hif_rdata(cir_hif_rdata)
  );

  // stage 2: ram data arrives, tail data registered
  reg [1:0] act_s2;
  reg [1:0] search_s2;
  reg [1:0] bank_s2;
  reg [1:0] first_s2;
  reg [1:0] shift_s2;
  reg [NPL_EXP_W-1:0] exp_s2[0:1];
  reg [1:0] copy_s2;
  reg [1:0] commit_s2;
  reg [1:0] tail_s2;
  reg [1:0] half_s2;
  reg [RADDR_W-1:0] row_s2[0:1];
  reg [TB_W-1:0] tb_s2[0:1];
  reg [NPL_TAP_W-1:0] tap_s2;
  reg two_seg_s2;
  reg [LANES*NPL_MF_W-1:0] mf_i_s2;
  reg [LANES*NPL_MF_W-1:0] mf_q_s2;
  reg [LANES*CW-1:0] y0_i_s2;
  reg [LANES*CW-1:0] y0_q_s2;
  reg [LANES*CW-1:0] y1_i_s2;
  reg [LANES*CW-1:0] y1_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_s2 <= 2'b00;
    else if (srst) act_s2 <= 2'b00;
    else act_s2 <= act_s1;
  end

  always @(posedge clk) begin
    search_s2  <= search_s1;
    bank_s2    <= bank_s1;
    first_s2   <= first_s1;
    shift_s2   <= shift_s1;
    copy_s2    <= copy_s1;
    commit_s2  <= commit_s1;
    tail_s2    <= tail_s1;
    half_s2    <= half_s1;
    tap_s2     <= tap_s1;
    two_seg_s2 <= two_seg_s1;
    for (g = 0; g < 2; g = g + 1) begin
      exp_s2[g] <= exp_s1[g];
      row_s2[g] <= row_s1[g];
      tb_s2[g]  <= tb_s1[g];
    end
    mf_i_s2 <= mf_i_s1;
    mf_q_s2 <= mf_q_s1;
    y0_i_s2 <= y0_i_s1;
    y0_q_s2 <= y0_q_s1;
    y1_i_s2 <= y1_i_s1;
    y1_q_s2 <= y1_q_s1;
  end

  // stage 3: old values selected and registered
  reg [1:0] act_s3;
  reg [1:0] search_s3;
  reg [1:0] bank_s3;
  reg [1:0] first_s3;
  reg [1:0] shift_s3;
  reg [NPL_EXP_W-1:0] exp_s3[0:1];
  reg [1:0] copy_s3;
  reg [1:0] commit_s3;
  reg [1:0] tail_s3;
  reg [1:0] half_s3;
  reg [RADDR_W-1:0] row_s3[0:1];
  reg [TB_W-1:0] tb_s3[0:1];
  reg [NPL_TAP_W-1:0] tap_s3;
  reg two_seg_s3;
  reg [BLOCK_W-1:0] old_a_s3[0:1];
  reg [BLOCK_W-1:0] old_b_s3[0:1];
  reg [LANES*NPL_MF_W-1:0] mf_i_s3;
  reg [LANES*NPL_MF_W-1:0] mf_q_s3;
  reg [LANES*CW-1:0] y0_i_s3;
  reg [LANES*CW-1:0] y0_q_s3;
  reg [LANES*CW-1:0] y1_i_s3;
  reg [LANES*CW-1:0] y1_q_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_s3 <= 2'b00;
    else if (srst) act_s3 <= 2'b00;
    else act_s3 <= act_s2;
  end

  always @(posedge clk) begin
    search_s3  <= search_s2;
    bank_s3    <= bank_s2;
    first_s3   <= first_s2;
    shift_s3   <= shift_s2;
    copy_s3    <= copy_s2;
    commit_s3  <= commit_s2;
    tail_s3    <= tail_s2;
    half_s3    <= half_s2;
    tap_s3     <= tap_s2;
    two_seg_s3 <= two_seg_s2;
    for (g = 0; g < 2; g = g + 1) begin
      exp_s3[g] <= exp_s2[g];
      row_s3[g] <= row_s2[g];
      tb_s3[g] <= tb_s2[g];
      old_a_s3[g] <= tail_s2[g] ? tail_a_bus[g*BLOCK_W+:BLOCK_W] :
                     ram_rdata[{bank_s2[g], copy_s2[g], half_s2[g]}];
      old_b_s3[g] <= tail_s2[g] ? tail_b_bus[g*BLOCK_W+:BLOCK_W] : ram_rdata[{1'b1, copy_s2[g], half_s2[g]}];
    end
    mf_i_s3 <= mf_i_s2;
    mf_q_s3 <= mf_q_s2;
    y0_i_s3 <= y0_i_s2;
    y0_q_s3 <= y0_q_s2;
    y1_i_s3 <= y1_i_s2;
    y1_q_s3 <= y1_q_s2;
  end

  // lanes
  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_lane
      localparam GRP = lane_g / 4;
      localparam SLOT = lane_g % 4;
      npl_cir_lane #(
          .MF_W (NPL_MF_W),
          .CW   (CW),
          .EXP_W(NPL_EXP_W)
      ) u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .search_s3 (search_s3[GRP]),
          .two_seg_s3(two_seg_s3),
          .first_s3  (first_s3[GRP]),
          .shift_s3  (shift_s3[GRP]),
          .exp_s3    (exp_s3[GRP]),
          .leak      (cfg_leak),
          .prod_shift(cfg_prod_shift),
          .mf_i_s3   (mf_i_s3[lane_g*NPL_MF_W+:NPL_MF_W]),
          .mf_q_s3   (mf_q_s3[lane_g*NPL_MF_W+:NPL_MF_W]),
          .y0_i_s3   (y0_i_s3[lane_g*CW+:CW]),
          .y0_q_s3   (y0_q_s3[lane_g*CW+:CW]),
          .y1_i_s3   (y1_i_s3[lane_g*CW+:CW]),
          .y1_q_s3   (y1_q_s3[lane_g*CW+:CW]),
          .old_i_s3  (old_a_s3[GRP][SLOT*WORD_W+:CW]),
          .old_q_s3  (old_a_s3[GRP][SLOT*WORD_W+CW+:CW]),
          .prev_i_s3 (old_b_s3[GRP][SLOT*WORD_W+:CW]),
          .prev_q_s3 (old_b_s3[GRP][SLOT*WORD_W+CW+:CW]),
          .res_i_s6  (res_i_s6[lane_g*CW+:CW]),
          .res_q_s6  (res_q_s6[lane_g*CW+:CW]),
          .seg_i_s6  (segw_i_s6[lane_g*CW+:CW]),
          .seg_q_s6  (segw_q_s6[lane_g*CW+:CW]),
          .half_s4   (lane_half[lane_g]),
          .acc_sat_s4(lane_acc_sat[lane_g]),
          .d_sat_s6  (lane_d_sat[lane_g])
      );
    end
  endgenerate

  // stages 4 to 6, bank busy and saturation counts
  wire [NPL_CIR_ST_SAT_W-1:0] acc_sat_count;
  wire [NPL_CIR_ST_SAT_W-1:0] d_sat_count;
  wire sts_running = in_sts_phase && (count_sts < {1'b0, frm_nsts});

  npl_cir_flight #(
      .RADDR_W(RADDR_W),
      .TB_W   (TB_W)
  ) u_flight (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .phase_search (phase_search),
      .phase_accum  (phase_accum),
      .run_search   (run_search),
      .run_accum    (run_accum),
      .sts_running  (sts_running),
      .fp_busy      (fp_busy),
      .grp_act      (grp_act),
      .grp_mode     (grp_mode_bus),
      .grp_copy     (grp_copy),
      .rd_copy      (rd_copy),
      .rd_copy_n    (rd_copy_n),
      .act_s1       (act_s1),
      .search_s1    (search_s1),
      .bank_s1      (bank_s1),
      .copy_s1      (copy_s1),
      .act_s2       (act_s2),
      .search_s2    (search_s2),
      .bank_s2      (bank_s2),
      .copy_s2      (copy_s2),
      .act_s3       (act_s3),
      .search_s3    (search_s3),
      .bank_s3      (bank_s3),
      .copy_s3      (copy_s3),
      .commit_s3    (commit_s3),
      .tail_s3      (tail_s3),
      .half_s3      (half_s3),
      .row_s3       ({row_s3[1], row_s3[0]}),
      .tb_s3        ({tb_s3[1], tb_s3[0]}),
      .tap_s3       (tap_s3),
      .lane_acc_sat (lane_acc_sat),
      .lane_d_sat   (lane_d_sat),
      .grp_act_s4   (grp_act_s4),
      .grp_bank_s4  (grp_bank_s4),
      .act_s6       (act_s6),
      .search_s6    (search_s6),
      .bank_s6      (bank_s6),
      .copy_s6      (copy_s6),
      .commit_s6    (commit_s6),
      .tail_s6      (tail_s6),
      .half_s6      (half_s6),
      .row_s6       (row_s6),
      .tb_s6        (tb_s6),
      .tap_s6       (tap_s6),
      .acc_busy     (acc_busy),
      .cir_busy     (cir_busy),
      .acc_sat_count(acc_sat_count),
      .d_sat_count  (d_sat_count)
  );

  // search statistic stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cir_d_vld <= 1'b0;
    else if (srst) cir_d_vld <= 1'b0;
    else cir_d_vld <= |(act_s6 & search_s6);
  end

  always @(posedge clk) begin
    cir_d_tap <= tap_s6;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cir_d_i[lane*NPL_D_W+:NPL_D_W] <= {
        {(NPL_D_W - CW) {res_i_s6[lane*CW+CW-1]}}, res_i_s6[lane*CW+:CW]
      };
      cir_d_q[lane*NPL_D_W+:NPL_D_W] <= {
        {(NPL_D_W - CW) {res_q_s6[lane*CW+CW-1]}}, res_q_s6[lane*CW+:CW]
      };
    end
  end

  // symbol lengths are multiples of four taps
  wire unused_low = &{1'b0, tail_start[1:0]};

  assign cir_exp_pre = exp_pre;
  assign cir_exp_sts = exp_sts;
  assign cir_stat = {
    64'd0, d_sat_count, acc_sat_count, 8'd0, exp_sts, exp_pre, count_sts, count_pre
  };

endmodule
