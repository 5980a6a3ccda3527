module npl_top_chk #(
    parameter SESSIONS = 8
) (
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
    input wire        rrc_fifo_rsv,
    input wire [ 7:0] hif_cmd,
    input wire [SESSIONS*256-1:0] hif_sess_cfg,
    input wire        rrc_rec_push,
    input wire [31:0] rrc_rec_data,
    input wire        rrc_rx_arm,
    input wire        rrc_abort,
    input wire        sfd_fp_start,
    input wire        sfd_fp_bank,
    input wire        pay_rx_done
);

`include "npl_defs.vh"
`include "npl_regs.vh"
`include "npl_rec.vh"
`include "npl_rrc_regs.vh"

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

  // record bound
  // With E the cycle of pay_rx_done and S that of sfd_fp_start for the STS bank, the RX record
  // header comes no later than max(E + 3, S + 1,212), and never later than E + 1,036. A frame
  // whose PHR check fails has no pay_rx_done and is not followed here.
  localparam int END_LATENCY = 3;
  localparam int STS_RUN_LATENCY = 1212;
  localparam int END_GUARD = 1036;
  localparam int WAIT_W = 12;

  logic              bound_end_seen;
  logic              bound_sts_seen;
  logic [WAIT_W-1:0] bound_since_end;
  logic [WAIT_W-1:0] bound_since_sts;
  logic [NPL_REC_LEN_W-1:0] bound_left;

  wire bound_header = rrc_rec_push && (bound_left == '0);
  wire bound_rx_header = bound_header && (rrc_rec_data[NPL_REC_TYPE_LSB+:NPL_RTYPE_W] == NPL_RTYPE_RX);
  wire bound_sts_start = sfd_fp_start && sfd_fp_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_end_seen <= 1'b0;
      bound_sts_seen <= 1'b0;
      bound_since_end <= '0;
      bound_since_sts <= '0;
      bound_left <= '0;
    end else begin
      if (rrc_rec_push) begin
        bound_left <= (bound_left == '0) ? rrc_rec_data[NPL_REC_LEN_LSB+:NPL_REC_LEN_W] : bound_left - 1'b1;
      end

      if (rrc_rx_arm || rrc_abort || bound_rx_header) begin
        bound_end_seen <= 1'b0;
        bound_sts_seen <= 1'b0;
        bound_since_end <= '0;
        bound_since_sts <= '0;
      end else begin
        if (pay_rx_done) begin
          bound_end_seen <= 1'b1;
          bound_since_end <= WAIT_W'(1);
        end else if (bound_end_seen && bound_since_end != '1) begin
          bound_since_end <= bound_since_end + 1'b1;
        end
        if (bound_sts_start) begin
          bound_sts_seen <= 1'b1;
          bound_since_sts <= WAIT_W'(1);
        end else if (bound_sts_seen && bound_since_sts != '1) begin
          bound_since_sts <= bound_since_sts + 1'b1;
        end
      end
    end
  end

  rx_record_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_end_seen && !bound_rx_header && bound_since_end >= WAIT_W'(END_LATENCY)
      |-> bound_sts_seen && bound_since_sts < WAIT_W'(STS_RUN_LATENCY))
  else $error("no RX record %0d cycles after the frame's end and %0d after the STS run's start", bound_since_end,
              bound_since_sts);

  rx_record_end_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_end_seen && !bound_rx_header |-> bound_since_end <= WAIT_W'(END_GUARD))
  else $error("no RX record %0d cycles after the frame's end", END_GUARD);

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

  // record, message and session coverage
  logic [NPL_REC_LEN_W-1:0] push_left;
  logic [NPL_REC_LEN_W-1:0] push_word;
  logic                     push_payload;
  logic [              7:0] push_sess;
  wire                      push_header = rrc_rec_push && (push_left == '0);
  wire [3:0] header_type = rrc_rec_data[NPL_REC_TYPE_LSB+:NPL_RTYPE_W];
  wire [3:0] header_status = rrc_rec_data[NPL_REC_STATUS_LSB+:4];
  wire [7:0] header_sess = rrc_rec_data[NPL_REC_SESS_LSB+:8];
  wire [NPL_REC_LEN_W-1:0] header_len = rrc_rec_data[NPL_REC_LEN_LSB+:NPL_REC_LEN_W];
  wire header_payload = (header_type == NPL_RTYPE_RX) && (header_len > NPL_RX_FIXED_WORDS)
      && (header_status == NPL_ST_OK || header_status == NPL_ST_STS_FAIL || header_status == NPL_ST_CRC_ERROR);

  function automatic logic [31:0] control_word(input logic [SESSIONS*256-1:0] table_bits, input logic [7:0] sess);
    if (int'(sess) >= SESSIONS) return '0;
    return table_bits[int'(sess)*NPL_SESS_BITS+:32];
  endfunction

  function automatic logic [3:0] enabled_count(input logic [SESSIONS*256-1:0] table_bits);
    logic [3:0] count = '0;
    for (int s = 0; s < SESSIONS; s++) count += 4'(table_bits[s*NPL_SESS_BITS+NPL_SESS_ENABLE]);
    return count;
  endfunction

  function automatic logic legal_pair(input logic [3:0] rtype, input logic [3:0] status);
    case (rtype)
      NPL_RTYPE_RX:
      legal_pair = status inside {NPL_ST_OK, NPL_ST_NO_FRAME, NPL_ST_SFD_TIMEOUT, NPL_ST_CRC_ERROR,
                                  NPL_ST_STS_FAIL, NPL_ST_ABORTED, NPL_ST_KEY_NOT_READY, NPL_ST_PHR_ERROR,
                                  NPL_ST_SLOT_MISSED, NPL_ST_CFG_ERR};
      NPL_RTYPE_TX:
      legal_pair = status inside {NPL_ST_OK, NPL_ST_ABORTED, NPL_ST_TX_LATE, NPL_ST_KEY_NOT_READY,
                                  NPL_ST_TX_UNDERRUN, NPL_ST_CFG_ERR, NPL_ST_SLOT_MISSED};
      NPL_RTYPE_RANGE: legal_pair = status != NPL_ST_TX_LATE && status != NPL_ST_TX_UNDERRUN
          && status != NPL_ST_CFG_ERR && status <= NPL_ST_RETRY_LIMIT;
      NPL_RTYPE_SKIP: legal_pair = status == NPL_ST_SKIPPED;
      NPL_RTYPE_ERR: legal_pair = status == NPL_ST_KEY_NOT_READY || status == NPL_ST_CFG_ERR;
      default: legal_pair = 1'b0;
    endcase
  endfunction

  wire [31:0] header_control = control_word(hif_sess_cfg, header_sess);
  wire [31:0] payload_control = control_word(hif_sess_cfg, push_sess);

  // sampled one cycle after the push, from registers, so that both simulators see the same values
  logic       cov_record;
  logic [3:0] cov_type;
  logic [3:0] cov_status;
  logic       cov_range;
  logic       cov_hop;
  logic       cov_cont;
  logic       cov_role;
  logic       cov_message;
  logic [7:0] cov_kind;
  logic       cov_start;
  logic [3:0] cov_sessions;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_left <= '0;
      push_word <= '0;
      push_payload <= 1'b0;
      push_sess <= '0;
      cov_record <= 1'b0;
      cov_type <= '0;
      cov_status <= '0;
      cov_range <= 1'b0;
      cov_hop <= 1'b0;
      cov_cont <= 1'b0;
      cov_role <= 1'b0;
      cov_message <= 1'b0;
      cov_kind <= '0;
      cov_start <= 1'b0;
      cov_sessions <= '0;
    end else begin
      cov_record <= push_header;
      cov_range <= 1'b0;
      cov_message <= 1'b0;
      cov_start <= hif_cmd[NPL_CMD_SESS_START];
      if (hif_cmd[NPL_CMD_SESS_START]) cov_sessions <= enabled_count(hif_sess_cfg);

      if (push_header) begin
        push_left <= header_len;
        push_word <= '0;
        push_payload <= header_payload;
        push_sess <= header_sess;
        cov_type <= header_type;
        cov_status <= header_status;
        cov_range <= (header_type == NPL_RTYPE_RANGE) && header_control[NPL_SESS_ENABLE];
        cov_hop <= header_control[NPL_SESS_HOP];
        cov_cont <= header_control[NPL_SESS_CONT];
        cov_role <= header_control[NPL_SESS_ROLE];
      end else if (rrc_rec_push) begin
        push_left <= push_left - 1'b1;
        push_word <= push_word + 1'b1;
        // first payload byte is the message type
        if (push_payload && push_word == NPL_RX_FIXED_WORDS && payload_control[NPL_SESS_ENABLE]) begin
          cov_message <= 1'b1;
          cov_kind <= rrc_rec_data[7:0];
          cov_role <= payload_control[NPL_SESS_ROLE];
        end
      end
    end
  end

  record_type_status :
  assert property (@(posedge clk) disable iff (!rst_n) push_header |-> legal_pair(header_type, header_status))
  else $error("record of type %0d with status %0d", header_type, header_status);

  covergroup record_cg;
    type_status: coverpoint {cov_type, cov_status} {
      bins rx_ok = {{NPL_RTYPE_RX, NPL_ST_OK}};
      bins rx_no_frame = {{NPL_RTYPE_RX, NPL_ST_NO_FRAME}};
      bins rx_sfd_timeout = {{NPL_RTYPE_RX, NPL_ST_SFD_TIMEOUT}};
      bins rx_crc_error = {{NPL_RTYPE_RX, NPL_ST_CRC_ERROR}};
      bins rx_sts_fail = {{NPL_RTYPE_RX, NPL_ST_STS_FAIL}};
      bins rx_aborted = {{NPL_RTYPE_RX, NPL_ST_ABORTED}};
      bins rx_key_not_ready = {{NPL_RTYPE_RX, NPL_ST_KEY_NOT_READY}};
      bins rx_phr_error = {{NPL_RTYPE_RX, NPL_ST_PHR_ERROR}};
      bins rx_slot_missed = {{NPL_RTYPE_RX, NPL_ST_SLOT_MISSED}};
      bins tx_ok = {{NPL_RTYPE_TX, NPL_ST_OK}};
      bins tx_aborted = {{NPL_RTYPE_TX, NPL_ST_ABORTED}};
      bins tx_late = {{NPL_RTYPE_TX, NPL_ST_TX_LATE}};
      bins tx_key_not_ready = {{NPL_RTYPE_TX, NPL_ST_KEY_NOT_READY}};
      bins tx_underrun = {{NPL_RTYPE_TX, NPL_ST_TX_UNDERRUN}};
      bins tx_cfg_err = {{NPL_RTYPE_TX, NPL_ST_CFG_ERR}};
      bins tx_slot_missed = {{NPL_RTYPE_TX, NPL_ST_SLOT_MISSED}};
      bins range_ok = {{NPL_RTYPE_RANGE, NPL_ST_OK}};
      bins range_no_frame = {{NPL_RTYPE_RANGE, NPL_ST_NO_FRAME}};
      bins range_sfd_timeout = {{NPL_RTYPE_RANGE, NPL_ST_SFD_TIMEOUT}};
      bins range_crc_error = {{NPL_RTYPE_RANGE, NPL_ST_CRC_ERROR}};
      bins range_sts_fail = {{NPL_RTYPE_RANGE, NPL_ST_STS_FAIL}};
      bins range_aborted = {{NPL_RTYPE_RANGE, NPL_ST_ABORTED}};
      bins range_key_not_ready = {{NPL_RTYPE_RANGE, NPL_ST_KEY_NOT_READY}};
      bins range_skipped = {{NPL_RTYPE_RANGE, NPL_ST_SKIPPED}};
      bins range_phr_error = {{NPL_RTYPE_RANGE, NPL_ST_PHR_ERROR}};
      bins range_auth_fail = {{NPL_RTYPE_RANGE, NPL_ST_AUTH_FAIL}};
      bins range_slot_missed = {{NPL_RTYPE_RANGE, NPL_ST_SLOT_MISSED}};
      bins range_retry_limit = {{NPL_RTYPE_RANGE, NPL_ST_RETRY_LIMIT}};
      bins skip_skipped = {{NPL_RTYPE_SKIP, NPL_ST_SKIPPED}};
      bins err_key_not_ready = {{NPL_RTYPE_ERR, NPL_ST_KEY_NOT_READY}};
      bins err_cfg_err = {{NPL_RTYPE_ERR, NPL_ST_CFG_ERR}};
    }
  endgroup

  // only the pairs that a scheduled exchange can give, because Verilator ignores binsof
  covergroup message_cg;
    message_role: coverpoint {cov_role, cov_kind} {
      bins poll_responder = {{1'b1, 8'd1}};
      bins resp_initiator = {{1'b0, 8'd2}};
      bins final_responder = {{1'b1, 8'd3}};
      bins report_initiator = {{1'b0, 8'd4}};
    }
  endgroup

  covergroup session_cg;
    sessions: coverpoint cov_sessions {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins three_to_seven = {[3 : 7]};
      bins eight = {8};
    }
  endgroup

  covergroup exchange_cg;
    hop: coverpoint cov_hop {bins off = {0}; bins on = {1};}
    cont: coverpoint cov_cont {bins off = {0}; bins on = {1};}
    role: coverpoint cov_role {bins initiator = {0}; bins responder = {1};}
    hop_cont_role: cross hop, cont, role;
  endgroup

  record_cg record_cov = new();
  message_cg message_cov = new();
  session_cg session_cov = new();
  exchange_cg exchange_cov = new();

  // A covergroup's own clocking event was taken from one instance only on Verilator, so the
  // two instances of a top-level bench sampled on each other's edges. Each instance calls
  // sample() itself instead, never at time 0, while Verilator still holds random state.
  always @(posedge clk) begin
    if (rst_n && $time > 0) begin
      if (cov_record) record_cov.sample();
      if (cov_message) message_cov.sample();
      if (cov_start) session_cov.sample();
      if (cov_range) exchange_cov.sample();
    end
  end

endmodule

bind npl_top npl_top_chk #(
    .SESSIONS(SESSIONS)
) u_npl_top_chk (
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
    .rrc_fifo_rsv(rrc_fifo_rsv),
    .hif_cmd     (hif_cmd),
    .hif_sess_cfg(hif_sess_cfg),
    .rrc_rec_push(rrc_rec_push),
    .rrc_rec_data(rrc_rec_data),
    .rrc_rx_arm  (rrc_rx_arm),
    .rrc_abort   (rrc_abort),
    .sfd_fp_start(sfd_fp_start),
    .sfd_fp_bank (sfd_fp_bank),
    .pay_rx_done (pay_rx_done)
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
