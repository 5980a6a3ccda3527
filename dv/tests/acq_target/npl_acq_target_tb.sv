module npl_acq_target_tb #(
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6,
    parameter DEPTH     = 16384
) (
    input  logic                            rst_n,
    input  logic [                   255:0] cfg_acq,
    input  logic [                   255:0] cfg_cir,
    input  logic [                   255:0] cfg_frm,
    input  logic [                   253:0] code_tbl,
    input  logic                            load,
    input  logic                            start,
    input  logic [                    15:0] length,
    output logic                            running,
    output logic                            done,
    output logic                            det_seen,
    output logic [                    15:0] det_cycle,
    output logic [                     9:0] det_tap,
    output logic [                     4:0] det_bin
);

  localparam LANES = 8;

  // The clock is made here rather than by the test, which keeps the simulator
  // from calling into Python on every edge.
  logic clk = 1'b0;
  always #8 clk = ~clk;

  localparam TRK_W = 10;
  localparam WORD_W = 2 * LANES * TRK_W;

  // samples played from memory, written by the test as a hex file
  logic [WORD_W-1:0] samples[0:DEPTH-1];

  always @(posedge clk) begin
    if (load) $readmemh("samples.hex", samples);
  end

  wire [10:0] period = {4'd0, cfg_frm[6:0]} << cfg_frm[10:8];
  logic [15:0] cycle;
  logic [10:0] tap;
  logic trk_vld;
  logic [LANES*TRK_W-1:0] trk_i;
  logic [LANES*TRK_W-1:0] trk_q;
  logic [9:0] trk_tap;
  wire [10:0] tap_next = (tap + 11'd8 >= period) ? tap + 11'd8 - period : tap + 11'd8;

  wire acq_mf_vld;
  wire [LANES*18-1:0] acq_mf_i;
  wire [LANES*18-1:0] acq_mf_q;
  wire [9:0] acq_mf_tap;
  wire [2*LANES*18-1:0] acq_seg_i;
  wire [2*LANES*18-1:0] acq_seg_q;
  wire acq_det;
  wire [9:0] acq_det_tap;
  wire [4:0] acq_det_bin;
  wire cir_d_vld;
  wire [LANES*24-1:0] cir_d_i;
  wire [LANES*24-1:0] cir_d_q;
  wire [9:0] cir_d_tap;
  // The search phase is held a few cycles past the end of playback so that the
  // statistic stream drains before the phase changes.
  logic [4:0] drain;
  wire [2:0] phase = (running || drain != 0) ? 3'd1 : 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain <= 5'd0;
    else if (running) drain <= 5'd31;
    else if (drain != 0) drain <= drain - 5'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      done <= 1'b0;
      det_seen <= 1'b0;
      cycle <= 16'd0;
      tap <= 11'd0;
      trk_vld <= 1'b0;
    end else begin
      trk_vld <= 1'b0;
      if (start) begin
        running <= 1'b1;
        done <= 1'b0;
        det_seen <= 1'b0;
        cycle <= 16'd0;
        tap <= 11'd0;
      end else if (running) begin
        trk_vld <= 1'b1;
        trk_i <= samples[cycle][0+:LANES*TRK_W];
        trk_q <= samples[cycle][LANES*TRK_W+:LANES*TRK_W];
        trk_tap <= tap[9:0];
        tap <= tap_next;
        cycle <= cycle + 16'd1;
        if (acq_det) begin
          det_seen <= 1'b1;
          det_cycle <= cycle;
          det_tap <= acq_det_tap;
          det_bin <= acq_det_bin;
          running <= 1'b0;
          done <= 1'b1;
        end else if (cycle == length) begin
          running <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  npl_acq #(
      .CIR_TAPS(CIR_TAPS)
  ) u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (1'b0),
      .cfg           (cfg_acq),
      .cfg_frm       (cfg_frm),
      .hif_code_tbl  (code_tbl),
      .trk_vld       (trk_vld),
      .trk_i         (trk_i),
      .trk_q         (trk_q),
      .trk_tap       (trk_tap),
      .sfd_phase     (phase),
      .sfd_mf_mode   (running ? 2'd1 : 2'd0),
      .sts_coef_vld  (1'b0),
      .sts_coef      (127'd0),
      .cir_d_vld     (cir_d_vld),
      .cir_d_i       (cir_d_i),
      .cir_d_q       (cir_d_q),
      .cir_d_tap     (cir_d_tap),
      .acq_mf_vld    (acq_mf_vld),
      .acq_mf_i      (acq_mf_i),
      .acq_mf_q      (acq_mf_q),
      .acq_mf_tap    (acq_mf_tap),
      .acq_seg_i     (acq_seg_i),
      .acq_seg_q     (acq_seg_q),
      .acq_det       (acq_det),
      .acq_det_tap   (acq_det_tap),
      .acq_det_bin   (acq_det_bin),
      .acq_det_diff_i(),
      .acq_det_diff_q(),
      .acq_det_qsum_i(),
      .acq_det_qsum_q(),
      .acq_coef_take (),
      .acq_stat      ()
  );

  npl_cir #(
      .CIR_TAPS(CIR_TAPS)
  ) u_cir (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (1'b0),
      .cfg           (cfg_cir),
      .cfg_frm       (cfg_frm),
      .sfd_phase     (phase),
      .acq_mf_vld    (acq_mf_vld),
      .acq_mf_i      (acq_mf_i),
      .acq_mf_q      (acq_mf_q),
      .acq_mf_tap    (acq_mf_tap),
      .acq_seg_i     (acq_seg_i),
      .acq_seg_q     (acq_seg_q),
      .sfd_commit_vld(1'b0),
      .sfd_commit    (1'b0),
      .fp_cir_rd     (1'b0),
      .fp_cir_bank   (1'b0),
      .fp_cir_row    (7'd0),
      .fp_busy       (1'b0),
      .hif_cir_rd    (1'b0),
      .hif_cir_bank  (1'b0),
      .hif_cir_tap   (10'd0),
      .cir_d_vld     (cir_d_vld),
      .cir_d_i       (cir_d_i),
      .cir_d_q       (cir_d_q),
      .cir_d_tap     (cir_d_tap),
      .cir_fp_rvld   (),
      .cir_fp_rdata  (),
      .cir_hif_rvld  (),
      .cir_hif_rdata (),
      .cir_busy      (),
      .cir_exp_pre   (),
      .cir_exp_sts   (),
      .cir_stat      ()
  );

endmodule
