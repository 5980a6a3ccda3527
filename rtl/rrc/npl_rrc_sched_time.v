module npl_rrc_sched_time #(
    parameter CIR_TAPS = 1016
) (
    input  wire         clk,
    input  wire         rst_n,
    // the frame-format block is read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [255:0] frm_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 39:0] pl_slot_time,
    input  wire [ 39:0] pl_round_base,
    input  wire [ 39:0] w_slot_len,
    input  wire [ 39:0] w_round_len,
    input  wire [ 39:0] w_reply,
    input  wire [ 39:0] w_margin,
    input  wire [ 39:0] w_anchor,
    input  wire [  4:0] w_drift,
    input  wire [ 39:0] w_final_off,
    input  wire [  6:0] pl_len,
    input  wire         pl_rx,
    input  wire [  3:0] pl_slot,
    input  wire [  3:0] pl_final_slot,
    output reg  [ 39:0] lead_ticks,
    output reg  [ 39:0] sts_ticks,
    output reg  [ 39:0] lead_arm_ticks,
    output reg  [ 39:0] lead_rx_ticks,
    output reg  [ 39:0] final_tail_ticks,
    output reg  [ 39:0] pl_expect,
    output reg  [ 39:0] pl_expect_arm,
    output reg  [ 39:0] pl_tx_start,
    output reg          pl_rx_q,
    output reg  [ 39:0] pl_open,
    output reg  [ 39:0] pl_open_arm,
    output reg  [ 39:0] pl_close,
    output reg  [ 39:0] pl_acc
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_rrc_regs.vh"

  localparam TS_W = NPL_TS_W;
  localparam [TS_W-1:0] ARM_LEAD_TICKS = NPL_RRC_ARM_LEAD * NPL_TICK_CYCLE;
  localparam [TS_W-1:0] RX_END_TICKS = (NPL_RRC_ARM_LEAD + NPL_RRC_RX_END) * NPL_TICK_CYCLE;
  localparam integer STS_PULSES_N = CIR_TAPS / 8;
  localparam [7:0] STS_PULSES = STS_PULSES_N[7:0];

  // frame lengths in cycles
  wire [ 6:0] frm_k = frm_cfg[NPL_FRM_K_LSB+:NPL_FRM_K_W];
  wire [ 2:0] frm_llog2 = frm_cfg[NPL_FRM_LLOG2_LSB+:NPL_FRM_LLOG2_W];
  wire [ 7:0] frm_npre = frm_cfg[NPL_FRM_NPRE_LSB+:NPL_FRM_NPRE_W];
  wire [ 4:0] frm_nsfd = frm_cfg[NPL_FRM_NSFD_LSB+:NPL_FRM_NSFD_W];
  wire [ 6:0] frm_nsts = frm_cfg[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W];

  reg  [15:0] lead_symbols;
  wire [15:0] sym_chips = {9'd0, frm_k} << frm_llog2;
  wire [31:0] lead_chips = {16'd0, lead_symbols} * {16'd0, sym_chips};
  wire [15:0] sts_cycles = ({9'd0, frm_nsts} + 16'd1) * {8'd0, STS_PULSES};

  // data symbols of a message after its sts gap, 16 cycles each
  function [TS_W-1:0] tail_ticks;
    input [6:0] length;
    begin
      tail_ticks = {{(TS_W - 12) {1'b0}}, (12'd44 + {4'd0, length, 1'b0} * 12'd8 + 12'd44)} << 14;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_symbols <= 16'd0;
      lead_ticks <= {TS_W{1'b0}};
      sts_ticks <= {TS_W{1'b0}};
      lead_arm_ticks <= {TS_W{1'b0}};
      lead_rx_ticks <= {TS_W{1'b0}};
      final_tail_ticks <= {TS_W{1'b0}};
    end else begin
      lead_symbols <= {8'd0, frm_npre} + {11'd0, frm_nsfd};
      lead_ticks <= {1'b0, lead_chips, 7'd0};
      sts_ticks <= {14'd0, sts_cycles, 10'd0};
      lead_arm_ticks <= lead_ticks + ARM_LEAD_TICKS;
      lead_rx_ticks <= lead_ticks + RX_END_TICKS;
      final_tail_ticks <= sts_ticks + tail_ticks(NPL_MSG_LEN_FINAL);
    end
  end

  // partial sums of the plan
  reg [TS_W-1:0] pl_elapsed;
  reg [TS_W-1:0] pl_slot_end;
  reg [TS_W-1:0] pl_slot_arm;
  reg [TS_W-1:0] pl_lead_margin;
  reg [TS_W-1:0] pl_lead_arm_margin;
  reg [TS_W-1:0] pl_tail;
  reg pl_clip_q;
  reg pl_past_final;
  reg [TS_W-1:0] pl_low;
  reg [TS_W-1:0] pl_low_arm;
  reg [TS_W-1:0] pl_high;
  reg [TS_W-1:0] pl_end_tail;
  reg [TS_W-1:0] pl_widen;
  reg [TS_W-1:0] pl_open_w;
  reg [TS_W-1:0] pl_open_w_arm;
  reg [TS_W-1:0] pl_close_w;
  reg [TS_W-1:0] pl_acc_base;
  wire [TS_W-1:0] pl_shifted = (w_drift == 5'd0) ? {TS_W{1'b0}} : (pl_elapsed >> w_drift);

  // Planner sums are formed in every cycle, each from registers, and the step that needs
  // one reads it. Each sum is valid one cycle after its operands, so the chain from the
  // slot start to the window ends takes the steps TIMES to CLIP.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_expect <= {TS_W{1'b0}};
      pl_elapsed <= {TS_W{1'b0}};
      pl_slot_end <= {TS_W{1'b0}};
      pl_slot_arm <= {TS_W{1'b0}};
      pl_lead_margin <= {TS_W{1'b0}};
      pl_lead_arm_margin <= {TS_W{1'b0}};
      pl_tail <= {TS_W{1'b0}};
      pl_rx_q <= 1'b0;
      pl_clip_q <= 1'b0;
      pl_past_final <= 1'b0;
      pl_low <= {TS_W{1'b0}};
      pl_low_arm <= {TS_W{1'b0}};
      pl_high <= {TS_W{1'b0}};
      pl_expect_arm <= {TS_W{1'b0}};
      pl_tx_start <= {TS_W{1'b0}};
      pl_end_tail <= {TS_W{1'b0}};
      pl_widen <= {TS_W{1'b0}};
      pl_open_w <= {TS_W{1'b0}};
      pl_open_w_arm <= {TS_W{1'b0}};
      pl_close_w <= {TS_W{1'b0}};
      pl_acc_base <= {TS_W{1'b0}};
      pl_acc <= {TS_W{1'b0}};
      pl_open <= {TS_W{1'b0}};
      pl_open_arm <= {TS_W{1'b0}};
      pl_close <= {TS_W{1'b0}};
    end else begin
      // from the slot start and the session's words
      pl_expect <= pl_slot_time + w_reply;
      pl_slot_end <= pl_slot_time + w_slot_len;
      pl_slot_arm <= pl_slot_time - ARM_LEAD_TICKS;
      pl_lead_margin <= lead_ticks + w_margin;
      pl_lead_arm_margin <= lead_arm_ticks + w_margin;
      pl_tail <= sts_ticks + tail_ticks(pl_len);
      pl_rx_q <= pl_rx;
      pl_clip_q <= pl_rx & (pl_slot != 4'd0);
      pl_past_final <= pl_slot > pl_final_slot;

      // from the expected RMARKER
      pl_low <= pl_expect - pl_lead_margin;
      pl_low_arm <= pl_expect - pl_lead_arm_margin;
      pl_high <= pl_expect + w_margin;
      pl_expect_arm <= pl_expect - lead_arm_ticks;
      pl_tx_start <= pl_expect - lead_ticks;
      pl_elapsed <= pl_expect - w_anchor;
      pl_end_tail <= pl_slot_end - pl_tail;

      // drift allowance and window
      pl_widen <= (pl_shifted > w_round_len) ? w_round_len : pl_shifted;
      pl_open_w <= pl_low - pl_widen;
      pl_open_w_arm <= pl_low_arm - pl_widen;
      pl_close_w <= pl_high + pl_widen;

      // the REPORT slot lies past FINAL, where the count of slots between them wraps
      pl_acc_base <= pl_round_base + w_final_off;
      pl_acc <= pl_acc_base + (pl_past_final ? {w_slot_len[TS_W-5:0], 4'd0} : {TS_W{1'b0}});

      // receive windows clipped to the slot
      if (pl_clip_q & earlier_than(pl_open_w, pl_slot_time)) begin
        pl_open <= pl_slot_time;
        pl_open_arm <= pl_slot_arm;
      end else begin
        pl_open <= pl_open_w;
        pl_open_arm <= pl_open_w_arm;
      end
      pl_close <= (pl_clip_q & earlier_than(pl_end_tail, pl_close_w)) ? pl_end_tail : pl_close_w;
    end
  end

  // a before b on the 40-bit circle
  function earlier_than;
    input [TS_W-1:0] a;
    input [TS_W-1:0] b;
    reg [TS_W-1:0] d;
    begin
      d = a - b;
      earlier_than = d[TS_W-1];
    end
  endfunction

endmodule
