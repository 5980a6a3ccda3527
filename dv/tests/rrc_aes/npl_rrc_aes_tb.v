module npl_rrc_aes_tb #(
    parameter SESSIONS = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [           255:0] cfg,
    input  wire [SESSIONS*256-1:0] hif_sess_cfg,
    input  wire [             7:0] hif_cmd,
    input  wire                    hif_key_wr,
    input  wire [             1:0] hif_key_widx,
    input  wire [            31:0] hif_key_wdata,
    input  wire [    SESSIONS-1:0] rrc_blk_bound,
    input  wire                    sts_key_req,
    input  wire [             2:0] sts_key_sess,
    input  wire [            31:0] sts_key_ctr,
    input  wire                    aes_start,
    input  wire                    aes_op,
    input  wire [             2:0] aes_sess,
    input  wire [             1:0] aes_kind,
    input  wire [             4:0] aes_count,
    input  wire [           127:0] aes_block,
    input  wire [             4:0] aes_len,
    input  wire                    aes_flush,
    output wire                    aes_busy,
    output wire                    aes_done,
    output wire                    aes_error,
    output wire [             4:0] aes_draw,
    output wire [            63:0] aes_tag,
    output wire                    rrc_key_req,
    output wire                    key_rrc_gnt,
    output wire                    key_rrc_vld,
    output wire                    key_rrc_err,
    output wire                    key_sts_gnt,
    output wire                    key_sts_vld,
    output wire [    SESSIONS-1:0] key_ready,
    output wire                    key_evt_done,
    output wire                    key_evt_err,
    output wire [           127:0] key_stat
);

  wire [  2:0] rrc_key_sess;
  wire [  1:0] rrc_key_kind;
  wire [127:0] rrc_key_din;
  wire [127:0] key_rrc_dout;
  wire [127:0] key_sts_blk;
  wire [  2:0] key_sts_tag;
  wire         key_sts_err;
  wire         key_zeroizing;

  npl_key #(
      .SESSIONS(SESSIONS)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (1'b0),
      .cfg          (cfg),
      .hif_sess_cfg (hif_sess_cfg),
      .hif_cmd      (hif_cmd),
      .hif_key_wr   (hif_key_wr),
      .hif_key_widx (hif_key_widx),
      .hif_key_wdata(hif_key_wdata),
      .rrc_abort    (1'b0),
      .rrc_blk_bound(rrc_blk_bound),
      .rrc_blk_index(32'd0),
      .rrc_blk_host (1'b1),
      .sts_key_req  (sts_key_req),
      .sts_key_sess (sts_key_sess),
      .sts_key_ctr  (sts_key_ctr),
      .sts_key_tag  (3'd0),
      .rrc_key_req  (rrc_key_req),
      .rrc_key_sess (rrc_key_sess),
      .rrc_key_kind (rrc_key_kind),
      .rrc_key_din  (rrc_key_din),
      .key_sts_gnt  (key_sts_gnt),
      .key_sts_vld  (key_sts_vld),
      .key_sts_blk  (key_sts_blk),
      .key_sts_tag  (key_sts_tag),
      .key_sts_err  (key_sts_err),
      .key_rrc_gnt  (key_rrc_gnt),
      .key_rrc_vld  (key_rrc_vld),
      .key_rrc_dout (key_rrc_dout),
      .key_rrc_err  (key_rrc_err),
      .key_ready    (key_ready),
      .key_act_block(),
      .key_zeroizing(key_zeroizing),
      .key_evt_done (key_evt_done),
      .key_evt_err  (key_evt_err),
      .key_stat     (key_stat)
  );

  npl_rrc_aes #(
      .SESSIONS(SESSIONS)
  ) u_aes (
      .clk         (clk),
      .rst_n       (rst_n),
      .aes_start   (aes_start),
      .aes_op      (aes_op),
      .aes_sess    (aes_sess),
      .aes_kind    (aes_kind),
      .aes_count   (aes_count),
      .aes_block   (aes_block),
      .aes_len     (aes_len),
      .aes_flush   (aes_flush),
      .key_ready   (key_ready),
      .aes_busy    (aes_busy),
      .aes_done    (aes_done),
      .aes_error   (aes_error),
      .aes_draw    (aes_draw),
      .aes_tag     (aes_tag),
      .rrc_key_req (rrc_key_req),
      .rrc_key_sess(rrc_key_sess),
      .rrc_key_kind(rrc_key_kind),
      .rrc_key_din (rrc_key_din),
      .key_rrc_gnt (key_rrc_gnt),
      .key_rrc_vld (key_rrc_vld),
      .key_rrc_err (key_rrc_err),
      .key_rrc_dout(key_rrc_dout)
  );

endmodule
