module npl_rrc_aes #(
    parameter SESSIONS = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                aes_start,
    input  wire                aes_op,
    input  wire [         2:0] aes_sess,
    input  wire [         1:0] aes_kind,
    input  wire [         4:0] aes_count,
    input  wire [       127:0] aes_block,
    input  wire [         4:0] aes_len,
    input  wire                aes_flush,
    input  wire [SESSIONS-1:0] key_ready,
    output wire                aes_busy,
    output wire                aes_done,
    output wire                aes_error,
    output wire [         4:0] aes_draw,
    output wire [        63:0] aes_tag,
    output wire                rrc_key_req,
    output wire [         2:0] rrc_key_sess,
    output wire [         1:0] rrc_key_kind,
    output wire [       127:0] rrc_key_din,
    input  wire                key_rrc_gnt,
    input  wire                key_rrc_vld,
    input  wire                key_rrc_err,
    input  wire [       127:0] key_rrc_dout
);

  `include "npl_defs.vh"
  `include "npl_key_regs.vh"

  localparam OP_DRAW = 1'b0;
  localparam OP_TAG = 1'b1;
  localparam COUNT_W = 5;
  localparam WORD_W = 32;
  localparam PRODUCT_W = WORD_W + COUNT_W;
  localparam TAG_W = 64;
  localparam BYTES = NPL_AES_W / 8;
  localparam [4:0] LEN_MAX = 5'd16;
  localparam [7:0] CMAC_RB = 8'h87;
  localparam [3:0] SESS_LIMIT = SESSIONS[3:0];
  localparam [2:0] STEP_LAST = COUNT_W - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_REQ = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_MUL = 2'd3;

  // request
  reg  [           1:0] state_q;
  reg                   op_q;
  reg                   second_q;
  reg  [NPL_SESS_W-1:0] sess_q;
  reg  [NPL_KIND_W-1:0] kind_q;
  reg  [   COUNT_W-1:0] count_q;
  reg  [           4:0] len_q;
  reg  [ NPL_AES_W-1:0] message_q;
  reg  [ NPL_AES_W-1:0] din_q;
  wire                  start_ok;
  wire [           7:0] ready_all;
  wire                  sess_ok;
  wire                  kind_ok;
  wire                  len_ok;

  // key port bookkeeping
  reg                   owed_q;
  reg                   stale_q;
  wire                  response;
  wire                  taken;

  // cmac last block
  wire [ NPL_AES_W-1:0] subkey1;
  wire [ NPL_AES_W-1:0] subkey2;
  reg  [ NPL_AES_W-1:0] keep_mask;
  reg  [ NPL_AES_W-1:0] pad_bit;
  wire [ NPL_AES_W-1:0] last_block;

  // draw
  reg  [ PRODUCT_W-2:0] product_q;
  reg  [    WORD_W-1:0] word_q;
  reg  [           2:0] step_q;
  wire [ PRODUCT_W-1:0] product_next;

  // results
  reg                   done_q;
  reg                   error_q;
  reg  [   COUNT_W-1:0] draw_q;
  reg  [     TAG_W-1:0] tag_q;

  // argument checks
  generate
    if (SESSIONS < 8) begin : g_ready_pad
      assign ready_all = {{(8 - SESSIONS) {1'b0}}, key_ready};
    end else begin : g_ready
      assign ready_all = key_ready[7:0];
    end
  endgenerate

  assign sess_ok = ({1'b0, aes_sess} < SESS_LIMIT) && ready_all[aes_sess];
  assign kind_ok = (aes_op == OP_TAG) || (aes_kind == NPL_KIND_HOP) || (aes_kind == NPL_KIND_CONT);
  assign len_ok = (aes_op == OP_DRAW) || (aes_len <= LEN_MAX);
  assign start_ok = sess_ok && kind_ok && len_ok;

  // A flushed request may still owe a response. Requests wait until it has arrived,
  // so every response that is taken belongs to the request in flight.
  assign rrc_key_req = (state_q == ST_REQ) && !stale_q && !aes_flush;
  assign rrc_key_sess = sess_q;
  assign rrc_key_kind = kind_q;
  assign rrc_key_din = din_q;

  assign response = key_rrc_vld || key_rrc_err;
  assign taken = response && !stale_q && (state_q == ST_WAIT) && !aes_flush;

  // subkeys from L = AES(K, 0)
  assign subkey1 = {key_rrc_dout[NPL_AES_W-2:0], 1'b0} ^
      {{(NPL_AES_W - 8) {1'b0}}, key_rrc_dout[NPL_AES_W-1] ? CMAC_RB : 8'h00};
  assign subkey2 = {subkey1[NPL_AES_W-2:0], 1'b0} ^
      {{(NPL_AES_W - 8) {1'b0}}, subkey1[NPL_AES_W-1] ? CMAC_RB : 8'h00};

  // message bytes kept and the padding bit after them
  integer b;
  always @(*) begin
    keep_mask = {NPL_AES_W{1'b0}};
    pad_bit   = {NPL_AES_W{1'b0}};
    for (b = 0; b < BYTES; b = b + 1) begin
      if (len_q > b[4:0]) keep_mask[NPL_AES_W-1-8*b-:8] = 8'hFF;
      if (len_q == b[4:0]) pad_bit[NPL_AES_W-1-8*b] = 1'b1;
    end
  end

  assign last_block = (len_q == LEN_MAX) ? (message_q ^ subkey1) :
      ((message_q & keep_mask) | pad_bit) ^ subkey2;

  // multiply-high, most significant bit of the count first
  assign product_next = {product_q, 1'b0} +
      (count_q[COUNT_W-1] ? {{COUNT_W{1'b0}}, word_q} : {PRODUCT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q  <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      owed_q  <= key_rrc_gnt || (owed_q && !response);
      stale_q <= (aes_flush ? owed_q : stale_q) && !response;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      op_q <= OP_DRAW;
      second_q <= 1'b0;
      sess_q <= {NPL_SESS_W{1'b0}};
      kind_q <= NPL_KIND_HOP;
      count_q <= {COUNT_W{1'b0}};
      len_q <= 5'd0;
      message_q <= {NPL_AES_W{1'b0}};
      din_q <= {NPL_AES_W{1'b0}};
      product_q <= {(PRODUCT_W - 1) {1'b0}};
      word_q <= {WORD_W{1'b0}};
      step_q <= 3'd0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      draw_q <= {COUNT_W{1'b0}};
      tag_q <= {TAG_W{1'b0}};
    end else if (aes_flush) begin
      state_q <= ST_IDLE;
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (aes_start && !start_ok) begin
            done_q  <= 1'b1;
            error_q <= 1'b1;
          end else if (aes_start) begin
            state_q <= ST_REQ;
            op_q <= aes_op;
            second_q <= 1'b0;
            sess_q <= aes_sess;
            kind_q <= (aes_op == OP_TAG) ? NPL_KEY_KIND_MSG : aes_kind;
            count_q <= aes_count;
            len_q <= aes_len;
            message_q <= aes_block;
            din_q <= (aes_op == OP_TAG) ? {NPL_AES_W{1'b0}} : aes_block;
          end
        end

        ST_REQ: begin
          if (key_rrc_gnt) state_q <= ST_WAIT;
        end

        ST_WAIT: begin
          if (taken && key_rrc_err) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
            error_q <= 1'b1;
          end else if (taken && (op_q == OP_DRAW)) begin
            state_q <= ST_MUL;
            word_q <= key_rrc_dout[NPL_AES_W-1-:WORD_W];
            product_q <= {(PRODUCT_W - 1) {1'b0}};
            step_q <= 3'd0;
          end else if (taken && !second_q) begin
            state_q <= ST_REQ;
            second_q <= 1'b1;
            din_q <= last_block;
          end else if (taken) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
            tag_q   <= key_rrc_dout[NPL_AES_W-1-:TAG_W];
          end
        end

        default: begin
          product_q <= product_next[PRODUCT_W-2:0];
          count_q <= {count_q[COUNT_W-2:0], 1'b0};
          step_q <= step_q + 1'b1;
          if (step_q == STEP_LAST) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
            draw_q  <= product_next[PRODUCT_W-1-:COUNT_W];
          end
        end
      endcase
    end
  end

  assign aes_busy  = (state_q != ST_IDLE);
  assign aes_done  = done_q;
  assign aes_error = error_q;
  assign aes_draw  = draw_q;
  assign aes_tag   = tag_q;

endmodule
