module npl_rrc_xchg #(
    parameter SESSIONS = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire [   SESSIONS-1:0] stop,
    input  wire                   op_go,
    input  wire [            1:0] op_kind,
    input  wire [            2:0] op_sess,
    input  wire [            7:0] op_msg,
    input  wire                   op_role,
    input  wire                   op_report,
    input  wire                   op_retry_ok,
    input  wire [            3:0] op_attempt,
    input  wire [            4:0] op_round,
    input  wire [           31:0] op_blk,
    input  wire [           39:0] op_final_time,
    input  wire [            7:0] op_ident,
    input  wire [            3:0] op_slot,
    input  wire [            3:0] op_cprime,
    input  wire [           31:0] op_resp_id,
    input  wire [SESSIONS*32-1:0] key_block,
    input  wire [           15:0] tx_ant_delay,
    input  wire                   seq_sched,
    input  wire                   seq_end,
    input  wire [            3:0] seq_end_status,
    input  wire [           39:0] seq_end_ts,
    input  wire [            2:0] seq_end_flags,
    input  wire [            6:0] seq_end_len,
    input  wire                   seq_pay_vld,
    input  wire [            2:0] seq_pay_index,
    input  wire [           31:0] seq_pay_word,
    input  wire                   seq_wait,
    input  wire                   seq_busy,
    output reg                    tag_req,
    output reg  [            2:0] tag_sess,
    output reg  [          127:0] tag_msg,
    output reg  [            4:0] tag_len,
    input  wire                   tag_done,
    input  wire                   tag_err,
    input  wire [           63:0] tag_value,
    output reg                    rng_done,
    output reg                    rng_push,
    output reg  [            3:0] rng_status,
    output reg  [          223:0] rng_words,
    output reg                    act_vld,
    output reg  [            1:0] act_kind,
    output reg                    anchor_vld,
    output reg  [           39:0] anchor_ts,
    output reg  [            6:0] msg_len,
    output reg  [          191:0] msg_words,
    output wire [   SESSIONS-1:0] xchg_active
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_rrc_regs.vh"

  localparam ALL = SESSIONS;
  localparam INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam [3:0] SESS_LIMIT = SESSIONS;

  localparam TS_W = NPL_TS_W;

  localparam [1:0] ACT_NEXT = 2'd0;
  localparam [1:0] ACT_RETRY = 2'd1;
  localparam [1:0] ACT_BLOCK = 2'd2;
  localparam [1:0] ACT_MISS = 2'd3;

  localparam X_W = 3;
  localparam [X_W-1:0] X_IDLE = 3'd0;
  localparam [X_W-1:0] X_RESULT = 3'd1;
  localparam [X_W-1:0] X_DECIDE = 3'd2;
  localparam [X_W-1:0] X_TAG = 3'd3;
  localparam [X_W-1:0] X_TOF = 3'd4;
  localparam [X_W-1:0] X_REPORT_TAG = 3'd5;
  localparam [X_W-1:0] X_OUT = 3'd6;

  // what the step after the tag does
  localparam [1:0] AFTER_STORE = 2'd0;
  localparam [1:0] AFTER_FINAL = 2'd1;
  localparam [1:0] AFTER_REPORT = 2'd2;

  // per-session exchange values
  reg [TS_W-1:0] first_ts_q[0:ALL-1];
  reg [TS_W-1:0] second_ts_q[0:ALL-1];
  reg [31:0] ra_q[0:ALL-1];
  reg [31:0] da_q[0:ALL-1];
  reg [31:0] peer_q[0:ALL-1];
  reg [31:0] tof_q[0:ALL-1];
  reg [63:0] tag_q[0:ALL-1];
  reg [2:0] flags_q[0:ALL-1];
  reg [ALL-1:0] sent_q;
  reg [ALL-1:0] active_q;

  // operation in the sequencer
  reg cur_sched;
  reg [1:0] cur_kind;
  reg [2:0] cur_sess;
  wire [INDEX_W-1:0] cur_at = cur_sess[INDEX_W-1:0];
  wire [INDEX_W-1:0] op_at = op_sess[INDEX_W-1:0];
  wire op_known = {1'b0, op_sess} < SESS_LIMIT;
  reg [7:0] cur_msg;
  reg cur_role;
  reg cur_report;
  reg cur_retry_ok;
  reg [3:0] cur_attempt;
  reg [4:0] cur_round;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] cur_blk;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TS_W-1:0] cur_final_time;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] cur_ident;
  reg [3:0] cur_slot;
  reg [3:0] cur_cprime;
  reg [31:0] cur_resp_id;

  // result of the operation
  reg [X_W-1:0] state;
  reg [3:0] res_status;
  reg [TS_W-1:0] res_ts;
  reg [2:0] res_flags;
  reg [6:0] res_len;
  reg [31:0] pay_q[0:NPL_MSG_WORDS-1];
  reg [1:0] after_q;
  reg [31:0] res_first;
  reg [31:0] res_second;
  reg [31:0] res_final_stamp;
  reg [63:0] want_tag_q;
  reg tof_start;
  reg [31:0] tof_ra;
  reg [31:0] tof_rb;
  reg [31:0] tof_da;
  reg [31:0] tof_db;
  // the exchange waits for the done pulse, busy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire tof_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tof_done;
  wire [31:0] tof_value;

  npl_rrc_tof u_tof (
      .clk      (clk),
      .rst_n    (rst_n),
      .tof_start(tof_start),
      .tof_ra   (tof_ra),
      .tof_rb   (tof_rb),
      .tof_da   (tof_da),
      .tof_db   (tof_db),
      .tof_abort(flush),
      .tof_busy (tof_busy),
      .tof_done (tof_done),
      .tof_value(tof_value)
  );

  // header and counters of the current operation
  wire [31:0] header_for = {3'd0, cur_round, cur_blk[7:0], cur_ident, cur_msg};
  wire [15:0] blk_rel = cur_blk[15:0] - key_block[cur_at*32+:16];
  wire [3:0] final_slot = cur_cprime + 4'd1;
  wire [3:0] report_slot = cur_cprime + 4'd2;
  wire [31:0] ctr_final = {blk_rel[15:0], cur_round, final_slot, 7'd0};
  wire [31:0] ctr_report = {blk_rel[15:0], cur_round, report_slot, 7'd0};
  wire [31:0] final_stamp = {cur_final_time[31:7], 7'd0} + {16'd0, tx_ant_delay};
  wire res_ok = (res_status == NPL_ST_OK);
  wire res_sts = (res_status == NPL_ST_STS_FAIL);
  wire [6:0] want_len = (cur_msg == NPL_MSG_POLL) ? NPL_MSG_LEN_POLL :
      (cur_msg == NPL_MSG_RESP) ? NPL_MSG_LEN_RESP :
      (cur_msg == NPL_MSG_FINAL) ? NPL_MSG_LEN_FINAL : NPL_MSG_LEN_REPORT;
  wire header_ok = (res_len == want_len) & (pay_q[0] == header_for);
  wire accepted = res_ok & header_ok;
  // the header is checked before the STS result, so a frame for another end never ends
  // the exchange with STS_FAIL
  wire sts_hit = res_sts & header_ok;
  // a frame with a whole payload that was not accepted counts as no frame
  wire [3:0] res_fail = (res_ok | res_sts) ? NPL_ST_NO_FRAME : res_status;
  // Intervals modulo 2^32, the low bits of the 40-bit differences. The session's stored
  // timestamps and the FINAL stamp are registered with the result, so that no session
  // select or second sum lies in front of the subtractions.
  wire [31:0] since_first = res_ts[31:0] - res_first;
  wire [31:0] since_second = res_ts[31:0] - res_second;
  wire [31:0] reply_second = res_second - res_first;
  wire [31:0] final_after = res_final_stamp - res_ts[31:0];
  wire [2:0] flags_now = flags_q[cur_at] | res_flags;

  // own intervals of a failed attempt: Ra once RESP was accepted, Da once FINAL was
  // sent, Db once RESP was sent
  wire sent_now = sent_q[cur_at] | (~cur_role & (cur_msg == NPL_MSG_FINAL) & res_ok);
  wire [31:0] fail_ra = cur_role ? 32'd0 : ra_q[cur_at];
  wire [31:0] fail_da = (~cur_role & sent_now) ? da_q[cur_at] : 32'd0;
  wire [31:0] fail_db = (cur_role & sent_now) ? reply_second : 32'd0;

  // tag bytes as sent, most significant byte of the tag first
  function [63:0] tag_words;
    input [63:0] tag;
    begin
      tag_words = {bswap(tag[31:0]), bswap(tag[63:32])};
    end
  endfunction

  function [31:0] bswap;
    input [31:0] word;
    begin
      bswap = {word[7:0], word[15:8], word[23:16], word[31:24]};
    end
  endfunction

  function [31:0] range_word;
    input [3:0] attempt;
    input role;
    input [2:0] flags;
    input [4:0] round;
    input [15:0] blk;
    begin
      range_word = {attempt, role, flags[2], flags[1], flags[0], 3'd0, round, blk};
    end
  endfunction

  // message of a transmission, built when the operation is handed over
  wire [31:0] go_header = {3'd0, op_round, op_blk[7:0], op_ident, op_msg};
  wire [63:0] go_tag = tag_words(tag_q[op_at]);
  reg [191:0] go_words;
  reg [6:0] go_len;
  always @(*) begin
    go_words = {160'd0, go_header};
    go_len = NPL_MSG_LEN_POLL;
    case (op_msg)
      NPL_MSG_RESP: begin
        go_words = {128'd0, op_resp_id, go_header};
        go_len = NPL_MSG_LEN_RESP;
      end
      NPL_MSG_FINAL: begin
        go_words = {go_tag, peer_q[op_at], da_q[op_at], ra_q[op_at], go_header};
        go_len = NPL_MSG_LEN_FINAL;
      end
      NPL_MSG_REPORT: begin
        go_words = {64'd0, go_tag, tof_q[op_at], go_header};
        go_len = NPL_MSG_LEN_REPORT;
      end
      default: ;
    endcase
  end

  assign xchg_active = active_q[SESSIONS-1:0];

  integer s;
  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < ALL; s = s + 1) begin
        first_ts_q[s] <= {TS_W{1'b0}};
        second_ts_q[s] <= {TS_W{1'b0}};
        ra_q[s] <= 32'd0;
        da_q[s] <= 32'd0;
        peer_q[s] <= 32'd0;
        tof_q[s] <= 32'd0;
        tag_q[s] <= 64'd0;
        flags_q[s] <= 3'd0;
        sent_q[s] <= 1'b0;
      end
      for (w = 0; w < NPL_MSG_WORDS; w = w + 1) begin
        pay_q[w] <= 32'd0;
      end
      active_q <= {ALL{1'b0}};
      cur_sched <= 1'b0;
      cur_kind <= NPL_OPK_TX;
      cur_sess <= 3'd0;
      cur_msg <= 8'd0;
      cur_role <= 1'b0;
      cur_report <= 1'b0;
      cur_retry_ok <= 1'b0;
      cur_attempt <= 4'd0;
      cur_round <= 5'd0;
      cur_blk <= 32'd0;
      cur_final_time <= {TS_W{1'b0}};
      cur_ident <= 8'd0;
      cur_slot <= 4'd0;
      cur_cprime <= 4'd1;
      cur_resp_id <= 32'd0;
      state <= X_IDLE;
      res_status <= NPL_ST_OK;
      res_ts <= {TS_W{1'b0}};
      res_flags <= 3'd0;
      res_len <= 7'd0;
      after_q <= AFTER_STORE;
      res_first <= 32'd0;
      res_second <= 32'd0;
      res_final_stamp <= 32'd0;
      want_tag_q <= 64'd0;
      tag_req <= 1'b0;
      tag_sess <= 3'd0;
      tag_msg <= 128'd0;
      tag_len <= 5'd0;
      tof_start <= 1'b0;
      tof_ra <= 32'd0;
      tof_rb <= 32'd0;
      tof_da <= 32'd0;
      tof_db <= 32'd0;
      rng_done <= 1'b0;
      rng_push <= 1'b0;
      rng_status <= NPL_ST_OK;
      rng_words <= 224'd0;
      act_vld <= 1'b0;
      act_kind <= ACT_NEXT;
      anchor_vld <= 1'b0;
      anchor_ts <= {TS_W{1'b0}};
      msg_len <= 7'd0;
      msg_words <= 192'd0;
    end else begin
      tag_req <= 1'b0;
      tof_start <= 1'b0;
      rng_done <= 1'b0;
      act_vld <= 1'b0;
      anchor_vld <= 1'b0;

      // a scheduled operation is handed to the sequencer
      if (op_go & op_known) begin
        cur_kind <= op_kind;
        cur_sess <= op_sess;
        cur_msg <= op_msg;
        cur_role <= op_role;
        cur_report <= op_report;
        cur_retry_ok <= op_retry_ok;
        cur_attempt <= op_attempt;
        cur_round <= op_round;
        cur_blk <= op_blk;
        cur_final_time <= op_final_time;
        cur_ident <= op_ident;
        cur_slot <= op_slot;
        cur_cprime <= op_cprime;
        cur_resp_id <= op_resp_id;
        msg_len <= go_len;
        msg_words <= go_words;
        // every attempt starts clean at its POLL, and an initiator's exchange starts
        // with the arm of its POLL
        if (op_msg == NPL_MSG_POLL) begin
          flags_q[op_at] <= 3'd0;
          sent_q[op_at] <= 1'b0;
          ra_q[op_at] <= 32'd0;
          da_q[op_at] <= 32'd0;
          peer_q[op_at] <= 32'd0;
        end
        if ((op_kind == NPL_OPK_TX) && !op_role && (op_msg == NPL_MSG_POLL)) begin
          active_q[op_at] <= 1'b1;
        end
      end

      if (seq_pay_vld) begin
        pay_q[seq_pay_index] <= seq_pay_word;
      end

      case (state)
        X_IDLE: begin
          if (seq_end) begin
            cur_sched <= seq_sched;
            res_status <= seq_end_status;
            res_final_stamp <= final_stamp;
            state <= X_RESULT;
            for (w = 0; w < NPL_MSG_WORDS; w = w + 1) begin
              pay_q[w] <= 32'd0;
            end
          end
        end

        // the sequencer gives the timestamp one cycle after the end
        X_RESULT: begin
          res_ts <= seq_end_ts;
          res_first <= first_ts_q[cur_at][31:0];
          res_second <= second_ts_q[cur_at][31:0];
          res_flags <= (cur_kind == NPL_OPK_RX) ? seq_end_flags : 3'd0;
          res_len <= seq_end_len;
          if (!cur_sched) begin
            state <= X_IDLE;
          end else if (seq_wait) begin
            state <= X_DECIDE;
          end else if (!seq_busy) begin
            state <= X_IDLE;
          end
        end

        X_DECIDE: begin
          state <= X_OUT;
          rng_push <= 1'b0;
          rng_status <= res_status;
          act_kind <= ACT_BLOCK;
          rng_words <= {
            cur_role ? cur_resp_id : peer_q[cur_at],
            range_word(cur_attempt, cur_role, flags_now, cur_round, cur_blk[15:0]),
            fail_db,
            fail_da,
            32'd0,
            fail_ra,
            32'd0
          };
          if (cur_kind == NPL_OPK_RX) begin
            flags_q[cur_at] <= flags_now;
          end
          if (!cur_role) begin
            case (cur_msg)
              NPL_MSG_POLL: begin
                if (res_ok) begin
                  first_ts_q[cur_at] <= res_ts;
                  act_kind <= ACT_NEXT;
                end else begin
                  fail();
                end
              end
              NPL_MSG_RESP: begin
                if (accepted) begin
                  second_ts_q[cur_at] <= res_ts;
                  peer_q[cur_at] <= pay_q[1];
                  ra_q[cur_at] <= since_first;
                  da_q[cur_at] <= final_after;
                  tag_msg <= {ctr_final, bswap(since_first), bswap(final_after),
                              bswap(pay_q[1])};
                  tag_len <= 5'd16;
                  tag_sess <= cur_sess;
                  tag_req <= 1'b1;
                  after_q <= AFTER_STORE;
                  act_kind <= ACT_NEXT;
                  state <= X_TAG;
                end else if (sts_hit) begin
                  push_range(NPL_ST_STS_FAIL);
                end else if (cur_slot < cur_cprime) begin
                  // the next contention slot may still bring a RESP
                  act_kind <= ACT_MISS;
                end else begin
                  fail();
                end
              end
              NPL_MSG_FINAL: begin
                if (res_ok) begin
                  sent_q[cur_at] <= 1'b1;
                  if (cur_report) begin
                    act_kind <= ACT_NEXT;
                  end else begin
                    push_range(NPL_ST_OK);
                  end
                end else begin
                  fail();
                end
              end
              default: begin
                if (accepted) begin
                  want_tag_q <= {pay_q[3], pay_q[2]};
                  tag_msg <= {ctr_report, bswap(pay_q[1]), 64'd0};
                  tag_len <= 5'd8;
                  tag_sess <= cur_sess;
                  tag_req <= 1'b1;
                  after_q <= AFTER_REPORT;
                  state <= X_TAG;
                end else begin
                  push_range(sts_hit ? NPL_ST_STS_FAIL : res_fail);
                end
              end
            endcase
          end else begin
            case (cur_msg)
              NPL_MSG_POLL: begin
                if (accepted) begin
                  first_ts_q[cur_at] <= res_ts;
                  active_q[cur_at] <= 1'b1;
                  tof_q[cur_at] <= 32'd0;
                  anchor_vld <= 1'b1;
                  anchor_ts <= res_ts;
                  act_kind <= ACT_NEXT;
                end else begin
                  fail();
                end
              end
              NPL_MSG_RESP: begin
                if (res_ok) begin
                  second_ts_q[cur_at] <= res_ts;
                  sent_q[cur_at] <= 1'b1;
                  act_kind <= ACT_NEXT;
                end else begin
                  fail();
                end
              end
              NPL_MSG_FINAL: begin
                if (accepted & (pay_q[3] == cur_resp_id)) begin
                  ra_q[cur_at] <= pay_q[1];
                  da_q[cur_at] <= pay_q[2];
                  want_tag_q <= {pay_q[5], pay_q[4]};
                  tag_msg <= {ctr_final, bswap(pay_q[1]), bswap(pay_q[2]), bswap(pay_q[3])};
                  tag_len <= 5'd16;
                  tag_sess <= cur_sess;
                  tag_req <= 1'b1;
                  after_q <= AFTER_FINAL;
                  state <= X_TAG;
                end else if (sts_hit & (pay_q[3] == cur_resp_id)) begin
                  push_range(NPL_ST_STS_FAIL);
                end else begin
                  // the responder cannot tell a lost FINAL from one that was never sent
                  fail();
                end
              end
              default: begin
                active_q[cur_at] <= 1'b0;
              end
            endcase
          end
        end

        X_TAG: begin
          if (tag_done | tag_err) begin
            case (after_q)
              AFTER_STORE: begin
                if (tag_err) begin
                  fail();
                  state <= X_OUT;
                end else begin
                  tag_q[cur_at] <= tag_value;
                  state <= X_OUT;
                end
              end
              AFTER_REPORT: begin
                if (!tag_err && (tag_words(tag_value) == want_tag_q)) begin
                  rng_words[31:0] <= pay_q[1];
                  push_range(NPL_ST_OK);
                end else begin
                  push_range(NPL_ST_AUTH_FAIL);
                end
                state <= X_OUT;
              end
              default: begin
                if (!tag_err && (tag_words(tag_value) == want_tag_q)) begin
                  tof_ra <= pay_q[1];
                  tof_rb <= since_second;
                  tof_da <= pay_q[2];
                  tof_db <= reply_second;
                  tof_start <= 1'b1;
                  rng_words[63:32] <= pay_q[1];
                  rng_words[95:64] <= since_second;
                  rng_words[127:96] <= pay_q[2];
                  rng_words[159:128] <= reply_second;
                  state <= X_TOF;
                end else begin
                  push_range(NPL_ST_AUTH_FAIL);
                  state <= X_OUT;
                end
              end
            endcase
          end
        end

        X_TOF: begin
          if (tof_done) begin
            rng_words[31:0] <= tof_value;
            tof_q[cur_at] <= tof_value;
            rng_push <= 1'b1;
            rng_status <= NPL_ST_OK;
            if (cur_report) begin
              act_kind <= ACT_NEXT;
              tag_msg <= {ctr_report, bswap(tof_value), 64'd0};
              tag_len <= 5'd8;
              tag_sess <= cur_sess;
              tag_req <= 1'b1;
              state <= X_REPORT_TAG;
            end else begin
              act_kind <= ACT_BLOCK;
              active_q[cur_at] <= 1'b0;
              state <= X_OUT;
            end
          end
        end

        X_REPORT_TAG: begin
          if (tag_done | tag_err) begin
            tag_q[cur_at] <= tag_value;
            state <= X_OUT;
          end
        end

        X_OUT: begin
          rng_done <= 1'b1;
          act_vld <= 1'b1;
          if (act_kind != ACT_NEXT) begin
            active_q[cur_at] <= 1'b0;
          end
          state <= X_IDLE;
        end

        default: state <= X_IDLE;
      endcase

      if (flush) begin
        tof_start <= 1'b0;
        tag_req <= 1'b0;
        rng_done <= 1'b0;
        act_vld <= 1'b0;
        anchor_vld <= 1'b0;
        state <= X_IDLE;
      end
      if (stop != {ALL{1'b0}}) begin
        active_q <= active_q & ~stop;
      end
    end
  end

  // failed attempt: retry in the next round or end with RETRY_LIMIT
  task fail;
    begin
      if (cur_retry_ok) begin
        act_kind <= ACT_RETRY;
        rng_push <= 1'b0;
      end else begin
        act_kind <= ACT_BLOCK;
        rng_push <= 1'b1;
        rng_status <= NPL_ST_RETRY_LIMIT;
      end
    end
  endtask

  task push_range;
    input [3:0] status;
    begin
      act_kind <= ACT_BLOCK;
      rng_push <= 1'b1;
      rng_status <= status;
    end
  endtask

endmodule
