module npl_sfd_timeline (
    clk,
    rst_n,
    srst,
    stop,
    phase,
    vld_s1,
    mode_s1,
    beat_start,
    beat_end,
    data_sym,
    frm_nsts,
    match_now,
    fp_pre_seen,
    gap_start,
    last_sts_end,
    data_over,
    fp_start,
    fp_bank
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"

  localparam FP_STS_DELAY = 10;
  localparam [11:0] DATA_SYM_MAX = 12'd2200;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire stop;
  input wire [NPL_PH_W-1:0] phase;
  input wire vld_s1;
  input wire [NPL_MF_MODE_W-1:0] mode_s1;
  input wire beat_start;
  input wire beat_end;
  input wire data_sym;
  input wire [NPL_FRM_NSTS_W-1:0] frm_nsts;
  input wire match_now;
  input wire fp_pre_seen;
  output reg gap_start;
  output reg last_sts_end;
  output wire data_over;
  output reg fp_start;
  output reg fp_bank;

  reg [7:0] sts_syms;
  reg sts_started;
  reg fp_sts_due;
  reg [4:0] fp_sts_count;
  reg [11:0] data_syms;

  // sts and gap on the correlator stream, then the data mode
  // The first STS-mode outputs are windows that began inside the SFD, so their tap wrap
  // is lag 0 of STS symbol 0 and not the end of a symbol. Without an STS that wrap comes
  // as the gap ends, and the data follow.
  wire sts_end = beat_end && sts_started;
  wire no_sts = frm_nsts == {NPL_FRM_NSTS_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_syms     <= 8'd0;
      sts_started  <= 1'b0;
      gap_start    <= 1'b0;
      last_sts_end <= 1'b0;
      fp_sts_due   <= 1'b0;
      fp_sts_count <= 5'd0;
      data_syms    <= 12'd0;
    end else if (stop || phase == NPL_PH_IDLE) begin
      sts_syms     <= 8'd0;
      sts_started  <= 1'b0;
      gap_start    <= 1'b0;
      last_sts_end <= 1'b0;
      fp_sts_due   <= 1'b0;
      fp_sts_count <= 5'd0;
      data_syms    <= 12'd0;
    end else begin
      gap_start    <= 1'b0;
      last_sts_end <= 1'b0;
      if ((phase == NPL_PH_STS || phase == NPL_PH_GAP) && mode_s1 == NPL_MF_STS && vld_s1) begin
        if (beat_start) sts_started <= 1'b1;
        if (beat_start && !sts_started && no_sts) last_sts_end <= 1'b1;
        if (beat_start && sts_syms + sts_end + 1'b1 == {1'b0, frm_nsts}) gap_start <= 1'b1;
        if (sts_end) begin
          sts_syms <= sts_syms + 1'b1;
          if (sts_syms + 1'b1 == {1'b0, frm_nsts}) begin
            last_sts_end <= 1'b1;
            gap_start    <= phase == NPL_PH_STS;
            fp_sts_due   <= 1'b1;
            fp_sts_count <= FP_STS_DELAY;
          end
        end
      end
      if (fp_sts_due) begin
        if (fp_sts_count != 5'd0) fp_sts_count <= fp_sts_count - 1'b1;
        else if (fp_pre_seen) fp_sts_due <= 1'b0;
      end
      if (phase == NPL_PH_DATA && data_sym) data_syms <= data_syms + 1'b1;
    end
  end

  // First path runs. The preamble run starts two cycles after the match, so that the last reads of the
  // abandoned accumulation have left the bank. The STS run waits for the end of the preamble run.
  wire fp_sts_fire = fp_sts_due && fp_sts_count == 5'd0 && fp_pre_seen;
  reg [1:0] fp_pre_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fp_pre_due <= 2'b00;
    else if (stop) fp_pre_due <= 2'b00;
    else fp_pre_due <= {fp_pre_due[0], match_now};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_start <= 1'b0;
      fp_bank  <= NPL_BANK_PRE;
    end else if (srst) begin
      fp_start <= 1'b0;
    end else begin
      fp_start <= fp_pre_due[1] || fp_sts_fire;
      if (fp_pre_due[1]) fp_bank <= NPL_BANK_PRE;
      else if (fp_sts_fire) fp_bank <= NPL_BANK_STS;
    end
  end

  assign data_over = data_syms > DATA_SYM_MAX;

endmodule
