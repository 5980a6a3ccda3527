module npl_tx_tb #(
    parameter CIR_TAPS = 1016
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [29:0]          time_init,
    input  wire                 srst,
    input  wire [255:0]         cfg_tx,
    input  wire [255:0]         cfg_sts,
    input  wire [255:0]         cfg_frm,
    input  wire [253:0]         code_tbl,
    input  wire [31:0]          sfd_tbl,
    input  wire [895:0]         sts_map,
    input  wire                 rrc_tx_arm,
    input  wire                 rrc_tx_immediate,
    input  wire [39:0]          rrc_tx_time,
    input  wire                 rrc_abort,
    input  wire                 rrc_sts_arm,
    input  wire [2:0]           rrc_sts_sess,
    input  wire [31:0]          rrc_sts_ctr,
    input  wire                 key_sts_gnt,
    input  wire                 key_sts_vld,
    input  wire [127:0]         key_sts_blk,
    input  wire [2:0]           key_sts_tag,
    input  wire                 key_sts_err,
    input  wire                 pay_tx_rdy,
    input  wire                 pay_tx_bit,
    input  wire                 pay_tx_last,
    output reg  [39:0]          sfd_systime,
    output wire                 sts_key_req,
    output wire [2:0]           sts_key_sess,
    output wire [31:0]          sts_key_ctr,
    output wire [2:0]           sts_key_tag,
    output wire                 tx_pay_start,
    output wire                 tx_pay_rd,
    output wire [15:0]          tx_chip,
    output wire                 tx_active,
    output wire                 tx_busy,
    output wire                 tx_done,
    output wire                 tx_late,
    output wire [39:0]          tx_ts,
    output wire [3:0]           tx_status,
    output wire [127:0]         tx_stat,
    output wire [127:0]         sts_stat
);

  localparam STS_PULSES = CIR_TAPS / 8;

  wire         sts_tx_rdy;
  wire         sts_tx_pol;
  wire         sts_tx_primed;
  wire         sts_tx_key_err;
  wire         tx_sts_rd;
  wire         sts_coef_vld;
  wire [126:0] sts_coef;
  wire         sts_chk_done;
  wire         sts_fail;
  wire [15:0]  sts_fp_delta;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sfd_systime <= {time_init, 10'd0};
    else sfd_systime <= sfd_systime + 40'd1024;
  end

  npl_tx #(
      .STS_PULSES(STS_PULSES)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .cfg              (cfg_tx),
      .cfg_frm          (cfg_frm),
      .hif_code_tbl     (code_tbl),
      .hif_sfd_tbl      (sfd_tbl),
      .sfd_systime      (sfd_systime),
      .rrc_tx_arm       (rrc_tx_arm),
      .rrc_tx_immediate (rrc_tx_immediate),
      .rrc_tx_time      (rrc_tx_time),
      .rrc_abort        (rrc_abort),
      .sts_tx_rdy       (sts_tx_rdy),
      .sts_tx_pol       (sts_tx_pol),
      .sts_tx_primed    (sts_tx_primed),
      .sts_tx_key_err   (sts_tx_key_err),
      .pay_tx_rdy       (pay_tx_rdy),
      .pay_tx_bit       (pay_tx_bit),
      .pay_tx_last      (pay_tx_last),
      .tx_sts_rd        (tx_sts_rd),
      .tx_pay_start     (tx_pay_start),
      .tx_pay_rd        (tx_pay_rd),
      .tx_chip          (tx_chip),
      .tx_active        (tx_active),
      .tx_busy          (tx_busy),
      .tx_done          (tx_done),
      .tx_late          (tx_late),
      .tx_ts            (tx_ts),
      .tx_status        (tx_status),
      .tx_stat          (tx_stat)
  );

  npl_sts #(
      .STS_PULSES(STS_PULSES)
  ) u_sts (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .cfg           (cfg_sts),
      .cfg_frm       (cfg_frm),
      .hif_sts_map   (sts_map),
      .hif_cmd       (8'd0),
      .rrc_sts_arm   (rrc_sts_arm),
      .rrc_sts_tx    (1'b1),
      .rrc_sts_sess  (rrc_sts_sess),
      .rrc_sts_ctr   (rrc_sts_ctr),
      .rrc_abort     (rrc_abort),
      .sfd_phase     (3'd0),
      .tx_sts_rd     (tx_sts_rd),
      .acq_coef_take (1'b0),
      .key_sts_gnt   (key_sts_gnt),
      .key_sts_vld   (key_sts_vld),
      .key_sts_blk   (key_sts_blk),
      .key_sts_tag   (key_sts_tag),
      .key_sts_err   (key_sts_err),
      .fp_done       (1'b0),
      .fp_bank       (1'b0),
      .fp_tap        (10'd0),
      .fp_frac       (7'd0),
      .fp_fp_pow     (16'd0),
      .fp_ref_pow    (16'd0),
      .fp_sts_time   (18'd0),
      .fp_sts_pow    (16'd0),
      .fp_sts_peak   (16'd0),
      .fp_present    (1'b0),
      .fp_sts_weak   (1'b0),
      .sts_tx_rdy    (sts_tx_rdy),
      .sts_tx_pol    (sts_tx_pol),
      .sts_tx_primed (sts_tx_primed),
      .sts_tx_key_err(sts_tx_key_err),
      .sts_coef_vld  (sts_coef_vld),
      .sts_coef      (sts_coef),
      .sts_key_req   (sts_key_req),
      .sts_key_sess  (sts_key_sess),
      .sts_key_ctr   (sts_key_ctr),
      .sts_key_tag   (sts_key_tag),
      .sts_chk_done  (sts_chk_done),
      .sts_fail      (sts_fail),
      .sts_fp_delta  (sts_fp_delta),
      .sts_stat      (sts_stat)
  );

endmodule
