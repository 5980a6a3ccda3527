module npl_sfd_result (
    clk,
    rst_n,
    srst,
    stop,
    arm_clear,
    phase_idle,
    match_now,
    sts_expected,
    end_now,
    end_status,
    fp_start,
    fp_start_bank,
    fp_done,
    fp_bank,
    fp_tap,
    fp_frac,
    fp_joint,
    trk_ppm_vld,
    trk_ppm,
    ts_vld,
    fp_pre_seen,
    ts_go,
    ts_tap,
    ts_frac,
    ts_ppm,
    ts_joint,
    rx_end,
    rx_status,
    end_wait
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_sfd_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire stop;
  input wire arm_clear;
  input wire phase_idle;
  input wire match_now;
  input wire sts_expected;
  input wire end_now;
  input wire [NPL_STAT_W-1:0] end_status;
  input wire fp_start;
  input wire fp_start_bank;
  input wire fp_done;
  input wire fp_bank;
  input wire [NPL_TAP_W-1:0] fp_tap;
  input wire [NPL_FRAC_W-1:0] fp_frac;
  input wire fp_joint;
  input wire trk_ppm_vld;
  input wire [NPL_PPM_W-1:0] trk_ppm;
  input wire ts_vld;
  output reg fp_pre_seen;
  output wire ts_go;
  output wire [NPL_TAP_W-1:0] ts_tap;
  output wire [NPL_FRAC_W-1:0] ts_frac;
  output reg [NPL_PPM_W-1:0] ts_ppm;
  output reg ts_joint;
  output reg rx_end;
  output reg [NPL_STAT_W-1:0] rx_status;
  output reg end_wait;

  // first-path results of the frame
  reg [NPL_TAP_W-1:0] pre_tap;
  reg [NPL_FRAC_W-1:0] pre_frac;
  reg [NPL_TAP_W-1:0] sts_tap;
  reg [NPL_FRAC_W-1:0] sts_frac;
  reg sts_joint;
  reg sts_need;
  reg sts_run;
  reg sts_have;
  reg ppm_seen;
  reg ts_armed;
  reg ts_busy;
  reg [NPL_SFD_END_WAIT_W-1:0] wait_count;

  // An STS run that has not started by the end of the frame never will, because the timeline stops in IDLE.
  wire sts_resolved = !sts_need || sts_have || (phase_idle && !sts_run);
  wire wait_over = end_wait && (wait_count == NPL_SFD_END_WAIT);
  wire use_joint = sts_have && sts_joint;

  // A joint tap next to the preamble's whose fraction is clipped toward it is the preamble's own path,
  // which the fit at the wrong tap cannot reach, so the preamble run's first path is taken instead.
  localparam [NPL_FRAC_W-1:0] FRAC_LOW = {1'b1, {(NPL_FRAC_W - 1) {1'b0}}};
  localparam [NPL_FRAC_W-1:0] FRAC_HIGH = {1'b0, {(NPL_FRAC_W - 1) {1'b1}}};
  wire joint_clipped = (fp_tap == pre_tap + 1'b1 && fp_frac == FRAC_LOW) ||
                       (fp_tap + 1'b1 == pre_tap && fp_frac == FRAC_HIGH);

  assign ts_go = ts_armed && ((fp_pre_seen && ppm_seen && sts_resolved) || wait_over);
  assign ts_tap = use_joint ? sts_tap : pre_tap;
  assign ts_frac = use_joint ? sts_frac : pre_frac;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_tap     <= {NPL_TAP_W{1'b0}};
      pre_frac    <= {NPL_FRAC_W{1'b0}};
      sts_tap     <= {NPL_TAP_W{1'b0}};
      sts_frac    <= {NPL_FRAC_W{1'b0}};
      sts_joint   <= 1'b0;
      fp_pre_seen <= 1'b0;
      sts_need    <= 1'b0;
      sts_run     <= 1'b0;
      sts_have    <= 1'b0;
      ts_ppm      <= {NPL_PPM_W{1'b0}};
      ppm_seen    <= 1'b0;
      ts_armed    <= 1'b0;
      ts_busy     <= 1'b0;
      ts_joint    <= 1'b0;
    end else if (arm_clear || stop) begin
      fp_pre_seen <= 1'b0;
      sts_need    <= 1'b0;
      sts_run     <= 1'b0;
      sts_have    <= 1'b0;
      ppm_seen    <= 1'b0;
      ts_armed    <= 1'b0;
      ts_busy     <= 1'b0;
    end else begin
      if (fp_done && fp_bank == NPL_BANK_PRE && ts_armed) begin
        pre_tap     <= fp_tap;
        pre_frac    <= fp_frac;
        fp_pre_seen <= 1'b1;
      end
      if (fp_start && fp_start_bank == NPL_BANK_STS && ts_armed) sts_run <= 1'b1;
      if (fp_done && fp_bank == NPL_BANK_STS && sts_run) begin
        sts_tap   <= fp_tap;
        sts_frac  <= fp_frac;
        sts_joint <= fp_joint && !joint_clipped;
        sts_have  <= 1'b1;
        sts_run   <= 1'b0;
      end
      if (trk_ppm_vld) begin
        ts_ppm   <= trk_ppm;
        ppm_seen <= 1'b1;
      end
      if (match_now) begin
        ts_armed <= 1'b1;
        sts_need <= sts_expected;
      end else if (ts_go) begin
        ts_armed <= 1'b0;
        ts_joint <= use_joint;
      end
      if (ts_go) ts_busy <= 1'b1;
      else if (ts_vld) ts_busy <= 1'b0;
    end
  end

  // end of reception, held while the timestamp of a matched frame is still to come
  wire ts_pending = ts_armed || (ts_busy && !ts_vld);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_end     <= 1'b0;
      rx_status  <= NPL_ST_OK;
      end_wait   <= 1'b0;
      wait_count <= {NPL_SFD_END_WAIT_W{1'b0}};
    end else begin
      rx_end <= 1'b0;
      if (srst || stop) begin
        end_wait <= 1'b0;
      end else if (end_now) begin
        rx_status <= end_status;
        if (ts_pending) end_wait <= 1'b1;
        else rx_end <= 1'b1;
      end else if (end_wait && !ts_pending) begin
        end_wait <= 1'b0;
        rx_end   <= 1'b1;
      end
      if (!end_wait || srst || stop) wait_count <= {NPL_SFD_END_WAIT_W{1'b0}};
      else if (!wait_over) wait_count <= wait_count + 1'b1;
    end
  end

endmodule
