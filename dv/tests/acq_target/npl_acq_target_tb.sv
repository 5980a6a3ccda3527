module npl_acq_target_tb #(
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam TRK_W = NPL_TRK_W;
  localparam BYTE_W = 8;
  localparam GAP_CYCLES = 48;

  logic clk = 1'b0;
  always #8 clk = ~clk;

  logic rst_n;
  logic [255:0] settings[0:3];
  wire [255:0] cfg_acq = settings[0];
  wire [255:0] cfg_cir = settings[1];
  wire [255:0] cfg_frm = settings[2];
  wire [253:0] code_tbl = settings[3][253:0];
  wire [10:0] period = {4'd0, cfg_frm[6:0]} << cfg_frm[10:8];

  logic trk_vld;
  logic [LANES*TRK_W-1:0] trk_i;
  logic [LANES*TRK_W-1:0] trk_q;
  logic [9:0] trk_tap;
  logic [2:0] phase;
  logic [1:0] mf_mode;

  wire acq_mf_vld;
  wire [LANES*NPL_MF_W-1:0] acq_mf_i;
  wire [LANES*NPL_MF_W-1:0] acq_mf_q;
  wire [9:0] acq_mf_tap;
  wire [2*LANES*NPL_MF_W-1:0] acq_seg_i;
  wire [2*LANES*NPL_MF_W-1:0] acq_seg_q;
  wire acq_det;
  wire [9:0] acq_det_tap;
  wire [4:0] acq_det_bin;
  wire cir_d_vld;
  wire [LANES*NPL_D_W-1:0] cir_d_i;
  wire [LANES*NPL_D_W-1:0] cir_d_q;
  wire [9:0] cir_d_tap;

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
      .sfd_mf_mode   (mf_mode),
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

  // The statistic passes are counted on the D stream, and each decision takes the
  // pass of the candidate that it confirmed.
  logic [15:0] edges;
  logic [15:0] cand_pass;
  logic [15:0] dft_pass;
  wire d_edge = cir_d_vld && ((cir_d_tap == 0) || ({1'b0, cir_d_tap} + 11'd8 > period));

  always @(posedge clk) begin
    if (phase != NPL_PH_SEARCH) edges <= 16'd0;
    else if (d_edge) edges <= edges + 16'd1;
    if (u_acq.u_eval.start_ok) cand_pass <= edges - 16'd2;
    if (u_acq.u_eval.dft_load) dft_pass <= cand_pass;
  end

  // one trial: the prefix fills the delay line, then the search runs to the end of the
  // samples or to acq_det
  integer samples_fd;
  integer trials_fd;
  integer results_fd;
  integer evaluations_fd;
  integer trial;
  integer cycles;
  integer prefix;
  integer cycle;
  integer count;
  integer j;
  logic [2*LANES*BYTE_W-1:0] word;
  logic found_seen;
  integer found_cycle;
  integer found_tap;
  integer found_bin;
  integer found_pass;
  logic det_seen;
  integer det_cycle;
  integer det_tap;
  integer det_bin;

  // every second-stage decision, with the terms of its threshold test
  always @(posedge clk) begin
    if (u_acq.u_eval.judge)
      $fdisplay(evaluations_fd, "%0d %0d %0d %0d %0d", trial, dft_pass, u_acq.u_eval.dft_tap,
                u_acq.u_eval.best_en, u_acq.u_eval.dft_nf);
  end

  function automatic [TRK_W-1:0] widen(input [BYTE_W-1:0] value);
    logic signed [BYTE_W-1:0] s;
    begin
      s = value;
      widen = TRK_W'(s) <<< (TRK_W - ADC_WIDTH);
    end
  endfunction

  task automatic present(input logic [2*LANES*BYTE_W-1:0] value, input integer index, input logic search);
    begin
      for (j = 0; j < LANES; j = j + 1) begin
        trk_i[j*TRK_W+:TRK_W] <= widen(value[j*BYTE_W+:BYTE_W]);
        trk_q[j*TRK_W+:TRK_W] <= widen(value[(LANES+j)*BYTE_W+:BYTE_W]);
      end
      trk_vld <= 1'b1;
      trk_tap <= 10'((8 * index) % period);
      phase <= search ? NPL_PH_SEARCH : NPL_PH_IDLE;
    end
  endtask

  initial begin
    $readmemh("settings.hex", settings);
    samples_fd = $fopen("samples.bin", "rb");
    trials_fd = $fopen("trials.txt", "r");
    results_fd = $fopen("results.txt", "w");
    evaluations_fd = $fopen("evaluations.txt", "w");
    if (samples_fd == 0 || trials_fd == 0 || results_fd == 0) $fatal(1, "missing input files");
    trk_vld = 1'b0;
    trk_i = '0;
    trk_q = '0;
    trk_tap = '0;
    phase = NPL_PH_IDLE;
    mf_mode = NPL_MF_OFF;
    rst_n = 1'b1;
    #4 rst_n = 1'b0;
    #40 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    trial = 0;
    while ($fscanf(trials_fd, "%d %d\n", cycles, prefix) == 2) begin
      found_seen = 1'b0;
      det_seen = 1'b0;
      mf_mode <= NPL_MF_PRE;
      cycle = 0;
      while (cycle < cycles && !det_seen) begin
        count = $fread(word, samples_fd);
        if (count != 2 * LANES) $fatal(1, "samples end early in trial %0d", trial);
        present(word, cycle, cycle >= prefix);
        @(posedge clk);
        if (u_acq.u_eval.found && !found_seen) begin
          found_seen = 1'b1;
          found_cycle = cycle;
          found_tap = u_acq.u_eval.found_tap;
          found_bin = u_acq.u_eval.found_bin;
          found_pass = dft_pass;
        end
        if (acq_det) begin
          det_seen = 1'b1;
          det_cycle = cycle;
          det_tap = acq_det_tap;
          det_bin = acq_det_bin;
        end
        cycle = cycle + 1;
      end
      for (; cycle < cycles; cycle = cycle + 1) count = $fread(word, samples_fd);

      trk_vld <= 1'b0;
      phase <= NPL_PH_IDLE;
      mf_mode <= NPL_MF_OFF;
      repeat (GAP_CYCLES) @(posedge clk);
      if (found_seen)
        $fdisplay(results_fd, "%0d found %0d %0d %0d %0d det %0d %0d %0d %0d", trial, found_cycle, found_pass,
                  found_tap, found_bin, det_seen, det_cycle, det_tap, det_bin);
      else $fdisplay(results_fd, "%0d none", trial);
      trial = trial + 1;
    end
    $fclose(results_fd);
    $fclose(evaluations_fd);
    $finish;
  end

endmodule
