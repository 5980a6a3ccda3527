module npl_top_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        rx_en,
    input wire [15:0] tx_chip,
    input wire        tx_active,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        rrc_fifo_rsv
);

`include "npl_defs.vh"
`include "npl_regs.vh"
`include "npl_rec.vh"

  wire apb_done = psel && penable && pready;
  wire fifo_pop = apb_done && !pwrite && !pslverr && (paddr[15:2] == NPL_REG_FIFO_DATA[15:2]);

  // record framing of the words the host pops
  logic [NPL_REC_LEN_W-1:0] words_left;
  // every host arm and every scheduled operation takes one reservation and can end
  // in at most one RX record
  logic [31:0] rx_arms;
  logic [31:0] rx_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left <= '0;
      rx_arms <= '0;
      rx_records <= '0;
    end else begin
      if (rrc_fifo_rsv) rx_arms <= rx_arms + 1'b1;
      if (fifo_pop) begin
        if (words_left == 0) begin
          words_left <= prdata[NPL_REC_LEN_LSB+:NPL_REC_LEN_W];
          if (prdata[NPL_REC_TYPE_LSB+:NPL_RTYPE_W] == NPL_RTYPE_RX) rx_records <= rx_records + 1'b1;
        end else begin
          words_left <= words_left - 1'b1;
        end
      end
    end
  end

  // transmit output
  tx_chip_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_active |-> tx_chip == '0)
  else $error("tx_chip nonzero while tx_active is low");

  // half duplex
  no_tx_in_rx_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_active && rx_en))
  else $error("transmission overlaps an open receive window");

  // one record per armed receive
  no_extra_rx_record :
  assert property (@(posedge clk) disable iff (!rst_n) rx_records <= rx_arms)
  else $error("more RX records than armed receives");

  rx_record_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop && words_left == 0 && prdata[NPL_REC_TYPE_LSB+:NPL_RTYPE_W] == NPL_RTYPE_RX
      |-> prdata[NPL_REC_LEN_LSB+:NPL_REC_LEN_W] <= NPL_RX_MAX_WORDS)
  else $error("RX record longer than its maximum");

  // apb
  pready_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) pready && penable |-> psel)
  else $error("pready outside a transfer");

endmodule

bind npl_top npl_top_chk u_npl_top_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rx_en    (rx_en),
    .tx_chip  (tx_chip),
    .tx_active(tx_active),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .rrc_fifo_rsv(rrc_fifo_rsv)
);

// every armed receive ends in exactly one RX record, the receiver is on only inside a
// receive, every chip of a scheduled initiator frame lies inside the slot whose start is
// its RMARKER less REPLY, and no two such frames of a session share a slot
module npl_top_rng_chk #(
    parameter SESSIONS = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             7:0] hif_cmd,
    input logic [SESSIONS*256-1:0] hif_sess_cfg,
    input logic [            39:0] sfd_systime,
    input logic                    rrc_tx_arm,
    input logic [            39:0] rrc_tx_time,
    input logic                    rrc_sts_arm,
    input logic [             2:0] rrc_sts_sess,
    input logic                    rrc_fifo_rsv,
    input logic [             7:0] rrc_fifo_rsv_words,
    input logic                    rrc_fifo_rel,
    input logic                    rrc_rec_push,
    input logic [            31:0] rrc_rec_data,
    input logic                    rx_en,
    input logic                    tx_active
);

  localparam logic [7:0] RX_RESERVE = 8'd39;
  localparam logic [3:0] TYPE_RX = 4'd1;

  logic       op_open;
  logic       op_rx;
  logic [3:0] op_rx_records;
  logic [7:0] words_left;
  wire        rx_header = rrc_rec_push && (words_left == 8'd0) && (rrc_rec_data[31:28] == TYPE_RX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open <= 1'b0;
      op_rx <= 1'b0;
      op_rx_records <= '0;
      words_left <= '0;
    end else begin
      if (rrc_fifo_rel) op_open <= 1'b0;
      if (rrc_fifo_rsv) begin
        op_open <= 1'b1;
        op_rx <= rrc_fifo_rsv_words >= RX_RESERVE;
        op_rx_records <= '0;
      end else if (rx_header && op_rx_records != 4'hF) begin
        op_rx_records <= op_rx_records + 4'd1;
      end
      if (rrc_rec_push) words_left <= (words_left == 8'd0) ? rrc_rec_data[7:0] : words_left - 8'd1;
    end
  end

  a_top_rx_one_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrc_fifo_rel && op_rx |-> op_rx_records == 4'd1)
  else $error("%m: receive ended with %0d RX records", op_rx_records);

  a_top_rx_en_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rx_en |-> op_open && op_rx)
  else $error("%m: receiver enabled outside a receive");

  localparam int CMD_TX_ARM = 3;
  localparam int CMD_SESS_START = 7;
  localparam int HOST_ARM_CYCLES = 3;

  logic [SESSIONS*256-1:0] sess_copy;
  logic [HOST_ARM_CYCLES:0] host_recent;
  logic [2:0] sts_sess_q;
  logic       frame_checked;
  logic       frame_pending;
  logic [39:0] slot_lo;
  logic [39:0] slot_len;
  logic [39:0] last_lo [SESSIONS];
  logic [SESSIONS-1:0] last_valid;
  logic       same_slot;

  function automatic logic [31:0] sess_word(input logic [SESSIONS*256-1:0] table_bits, input int s,
                                            input int w);
    return table_bits[s*256+w*32+:32];
  endfunction

  localparam int INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  wire [2:0] arm_sess = rrc_sts_arm ? rrc_sts_sess : sts_sess_q;
  wire [INDEX_W-1:0] arm_index = arm_sess[INDEX_W-1:0];
  wire scheduled_initiator = rrc_tx_arm && (host_recent == '0) && (int'(arm_sess) < SESSIONS)
      && sess_word(sess_copy, int'(arm_sess), 0)[0] && !sess_word(sess_copy, int'(arm_sess), 0)[1];
  wire [39:0] arm_lo = rrc_tx_time - 40'(sess_word(sess_copy, int'(arm_sess), 5));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_copy <= '0;
      host_recent <= '0;
      sts_sess_q <= '0;
      frame_pending <= 1'b0;
      frame_checked <= 1'b0;
      slot_lo <= '0;
      slot_len <= '0;
      last_valid <= '0;
      same_slot <= 1'b0;
    end else begin
      if (hif_cmd[CMD_SESS_START]) begin
        sess_copy <= hif_sess_cfg;
        last_valid <= '0;
      end
      host_recent <= {host_recent[HOST_ARM_CYCLES-1:0], hif_cmd[CMD_TX_ARM]};
      if (rrc_sts_arm) sts_sess_q <= rrc_sts_sess;
      same_slot <= 1'b0;
      if (scheduled_initiator) begin
        frame_pending <= 1'b1;
        slot_lo <= arm_lo;
        slot_len <= 40'(sess_word(sess_copy, int'(arm_sess), 4)[23:0]) << 10;
        same_slot <= last_valid[arm_index] && (last_lo[arm_index] == arm_lo);
        last_lo[arm_index] <= arm_lo;
        last_valid[arm_index] <= 1'b1;
      end else if (rrc_tx_arm) begin
        frame_pending <= 1'b0;
      end
      if (tx_active) frame_checked <= frame_pending;
      else if (frame_checked) begin
        frame_checked <= 1'b0;
        frame_pending <= 1'b0;
      end
    end
  end

  a_top_tx_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_active && frame_pending |-> (sfd_systime - slot_lo) < slot_len)
  else $error("%m: chip sent at %h outside the slot from %h", sfd_systime, slot_lo);

  a_top_tx_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !same_slot)
  else $error("%m: two frames of one session in the slot from %h", slot_lo);

endmodule

bind npl_top npl_top_rng_chk #(
    .SESSIONS(SESSIONS)
) u_npl_top_rng_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .hif_cmd           (hif_cmd),
    .hif_sess_cfg      (hif_sess_cfg),
    .sfd_systime       (sfd_systime),
    .rrc_tx_arm        (rrc_tx_arm),
    .rrc_tx_time       (rrc_tx_time),
    .rrc_sts_arm       (rrc_sts_arm),
    .rrc_sts_sess      (rrc_sts_sess),
    .rrc_fifo_rsv      (rrc_fifo_rsv),
    .rrc_fifo_rsv_words(rrc_fifo_rsv_words),
    .rrc_fifo_rel      (rrc_fifo_rel),
    .rrc_rec_push      (rrc_rec_push),
    .rrc_rec_data      (rrc_rec_data),
    .rx_en             (rx_en),
    .tx_active         (tx_active)
);
