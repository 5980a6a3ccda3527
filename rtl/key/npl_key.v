module npl_key #(
    parameter SESSIONS = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    srst,
    input  wire [           255:0] cfg,
    input  wire [SESSIONS*256-1:0] hif_sess_cfg,
    input  wire [             7:0] hif_cmd,
    input  wire                    hif_key_wr,
    input  wire [             1:0] hif_key_widx,
    input  wire [            31:0] hif_key_wdata,
    input  wire                    rrc_abort,
    input  wire [    SESSIONS-1:0] rrc_blk_bound,
    input  wire [            31:0] rrc_blk_index,
    input  wire                    rrc_blk_host,
    input  wire                    sts_key_req,
    input  wire [             2:0] sts_key_sess,
    input  wire [            31:0] sts_key_ctr,
    input  wire [             2:0] sts_key_tag,
    input  wire                    rrc_key_req,
    input  wire [             2:0] rrc_key_sess,
    input  wire [             1:0] rrc_key_kind,
    input  wire [           127:0] rrc_key_din,
    output wire                    key_sts_gnt,
    output wire                    key_sts_vld,
    output wire [           127:0] key_sts_blk,
    output wire [             2:0] key_sts_tag,
    output wire                    key_sts_err,
    output wire                    key_rrc_gnt,
    output wire                    key_rrc_vld,
    output wire [           127:0] key_rrc_dout,
    output wire                    key_rrc_err,
    output wire [    SESSIONS-1:0] key_ready,
    output wire [ SESSIONS*32-1:0] key_act_block,
    output wire                    key_zeroizing,
    output wire                    key_evt_done,
    output wire                    key_evt_err,
    output wire [           127:0] key_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_key_regs.vh"
  `include "npl_rrc_regs.vh"

  localparam ZERO_CNT_W = 3;
  localparam [3:0] SESS_LIMIT = SESSIONS[3:0];
  localparam [NPL_KEY_ST_REF_W-1:0] REF_MAX = {NPL_KEY_ST_REF_W{1'b1}};

  // command operands
  wire                          cmd_key;
  wire                          cmd_zero;
  wire [        NPL_SESS_W-1:0] cfg_sess;
  wire                          cfg_op;
  wire [       NPL_EPOCH_W-1:0] cfg_epoch;
  wire [         NPL_CTR_W-1:0] cfg_floor;

  // zeroization
  reg  [        ZERO_CNT_W-1:0] zero_cnt_q;
  wire                          zeroizing;
  wire                          wipe;
  wire                          run;

  // store
  wire                          root_wr;
  wire                          root_valid;
  wire [         NPL_AES_W-1:0] root_key;
  wire                          epoch_fresh;
  wire [         NPL_AES_W-1:0] rd_key;
  wire [                  95:0] rd_upper;
  wire                          rd_active;
  wire                          rd_served;
  wire [         NPL_CTR_W-1:0] rd_floor;
  wire                          floor_active;
  wire                          floor_served;
  wire [         NPL_CTR_W-1:0] floor_value;
  wire [          SESSIONS-1:0] pend_valid;
  wire [          SESSIONS-1:0] act_valid;
  wire [          SESSIONS-1:0] exhausted;

  // activation at block boundaries
  wire [SESSIONS-1:0] bound_on;
  wire [SESSIONS-1:0] bound_drop;

  // kdf
  wire                          kdf_start;
  wire                          kdf_abort;
  wire                          kdf_req;
  wire [         NPL_AES_W-1:0] kdf_din;
  wire                          kdf_busy;
  wire [        NPL_SESS_W-1:0] kdf_sess;
  wire                          kdf_out_wr;
  wire [                   2:0] kdf_out_index;
  wire [         NPL_AES_W-1:0] kdf_out_data;
  wire                          kdf_commit;

  // arbiter and issue stage
  wire                          sts_flush;
  wire                          s1_free;
  wire                          gnt_sts_run;
  wire                          gnt_rrc_run;
  wire                          gnt_kdf;
  wire                          gnt_sts_zero;
  wire                          gnt_rrc_zero;
  reg                           s1_vld_q;
  reg  [                   1:0] s1_client_q;
  reg  [         NPL_TAG_W-1:0] s1_tag_q;
  reg  [        NPL_SESS_W-1:0] s1_sess_q;
  reg  [        NPL_KIND_W-1:0] s1_kind_q;
  reg  [         NPL_CTR_W-1:0] s1_ctr_q;
  reg  [         NPL_AES_W-1:0] s1_din_q;
  wire                          s1_is_sts;
  wire                          s1_is_rrc;
  wire                          s1_is_kdf;
  wire                          s1_sess_ok;
  wire                          s1_ok;
  wire                          s1_drop_now;
  wire                          s1_issue;
  wire                          s1_refuse;
  wire                          ctr_wr;

  // engine and its job
  wire                          eng_start;
  wire                          eng_busy;
  wire                          eng_last;
  wire                          eng_ready;
  wire [         NPL_AES_W-1:0] eng_key;
  wire [         NPL_AES_W-1:0] eng_din;
  wire [         NPL_AES_W-1:0] eng_dout;
  reg  [                   1:0] ej_client_q;
  reg                           ej_drop_q;
  reg  [         NPL_TAG_W-1:0] ej_tag_q;
  wire                          ej_drop_now;
  wire                          sts_done;
  wire                          rrc_done;
  wire                          kdf_done;

  // responses
  reg                           sts_vld_q;
  reg                           sts_err_q;
  reg  [         NPL_TAG_W-1:0] sts_tag_q;
  reg  [         NPL_AES_W-1:0] sts_blk_q;
  reg                           rrc_vld_q;
  reg                           rrc_err_q;
  reg  [         NPL_AES_W-1:0] rrc_dout_q;
  reg                           rrc_pend_q;
  wire                          rrc_resp;
  wire                          rrc_kill;

  // host commands and status
  wire                          cmd_derive;
  wire                          cmd_floor;
  wire                          cmd_sess_ok;
  reg  [                   3:0] cmd_cause;
  wire                          floor_wr;
  wire                          kdf_cut;
  reg                           evt_done_q;
  reg                           evt_err_q;
  reg                           done_q;
  reg                           err_q;
  reg  [NPL_KEY_ST_CAUSE_W-1:0] cause_q;
  reg  [        NPL_SESS_W-1:0] cmd_sess_q;
  reg  [  NPL_KEY_ST_REF_W-1:0] sts_ref_q;
  reg  [  NPL_KEY_ST_REF_W-1:0] rrc_ref_q;
  wire                          sts_refused;
  wire                          rrc_refused;

  assign cmd_key  = hif_cmd[NPL_CMD_KDF];
  assign cmd_zero = hif_cmd[NPL_CMD_ZEROIZE];
  assign cfg_sess = cfg[NPL_KEY_CFG_SESS_LSB+:NPL_SESS_W];

  // session identifier from the session table
  wire [NPL_SESS_ID_W-1:0] cfg_ident = hif_sess_cfg[cfg_sess*NPL_SESS_BITS+NPL_SESS_W_CTRL*32+NPL_SESS_ID_LSB+:NPL_SESS_ID_W];
  assign cfg_op = cfg[NPL_KEY_CFG_OP_LSB];
  assign cfg_epoch = cfg[NPL_KEY_CFG_EPOCH_LSB+:NPL_EPOCH_W];
  assign cfg_floor = cfg[NPL_KEY_CFG_FLOOR_LSB+:NPL_CTR_W];

  // zeroization window
  assign zeroizing = (zero_cnt_q != {ZERO_CNT_W{1'b0}});
  assign wipe = cmd_zero || zeroizing;
  assign run = !wipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_cnt_q <= {ZERO_CNT_W{1'b0}};
    end else if (cmd_zero) begin
      zero_cnt_q <= NPL_KEY_ZERO_CYCLES[ZERO_CNT_W-1:0];
    end else if (zeroizing) begin
      zero_cnt_q <= zero_cnt_q - 1'b1;
    end
  end

  // key material
  assign root_wr = hif_key_wr && run;

  npl_key_store #(
      .SESSIONS(SESSIONS)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (wipe),
      .root_wr     (root_wr),
      .root_widx   (hif_key_widx),
      .root_wdata  (hif_key_wdata),
      .root_valid  (root_valid),
      .root_key    (root_key),
      .epoch_wr    (kdf_start),
      .epoch_sess  (cfg_sess),
      .epoch_value (cfg_epoch),
      .epoch_fresh (epoch_fresh),
      .pend_begin  (kdf_start),
      .pend_wr     (kdf_out_wr),
      .pend_sess   (kdf_busy ? kdf_sess : cfg_sess),
      .pend_index  (kdf_out_index),
      .pend_data   (kdf_out_data),
      .pend_commit (kdf_commit),
      .blk_bound   (bound_on),
      .act_drop    (bound_drop),
      .rd_sess     (s1_sess_q),
      .rd_kind     (s1_is_sts ? NPL_KIND_STS : s1_kind_q),
      .rd_key      (rd_key),
      .rd_upper    (rd_upper),
      .rd_active   (rd_active),
      .rd_served   (rd_served),
      .rd_floor    (rd_floor),
      .ctr_wr      (ctr_wr),
      .ctr_sess    (s1_sess_q),
      .ctr_value   (s1_ctr_q),
      .floor_sess  (cfg_sess),
      .floor_active(floor_active),
      .floor_served(floor_served),
      .floor_value (floor_value),
      .floor_wr    (floor_wr),
      .floor_new   (cfg_floor),
      .pend_valid  (pend_valid),
      .act_valid   (act_valid),
      .exhausted   (exhausted)
  );

  // activation blocks of the pending and active sets
  reg  [31:0] pend_block_q[0:SESSIONS-1];
  reg  [31:0] act_block_q[0:SESSIONS-1];
  wire [31:0] cfg_act_block = cfg[NPL_KEY_CFG_ACT_BLOCK_LSB+:32];

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_block
      wire behind = $signed(rrc_blk_index - pend_block_q[g]) < 0;
      wire reached = rrc_blk_host | ~behind;
      assign bound_on[g] = rrc_blk_bound[g] & reached;
      assign bound_drop[g] = rrc_blk_bound[g] & ~rrc_blk_host & ~behind & kdf_busy &
          (kdf_sess == g);
      assign key_act_block[g*32+:32] = act_block_q[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_block_q[g] <= 32'd0;
          act_block_q[g]  <= 32'd0;
        end else begin
          if (kdf_start && (cfg_sess == g)) pend_block_q[g] <= cfg_act_block;
          if (bound_on[g] && pend_valid[g]) act_block_q[g] <= pend_block_q[g];
        end
      end
    end
  endgenerate

  // derivation sequencer
  assign kdf_abort = kdf_busy && root_wr;

  npl_key_kdf u_kdf (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (wipe),
      .start      (kdf_start),
      .start_sess (cfg_sess),
      .start_ident(cfg_ident),
      .start_epoch(cfg_epoch),
      .abort      (kdf_abort),
      .req        (kdf_req),
      .req_din    (kdf_din),
      .gnt        (gnt_kdf),
      .rsp_vld    (kdf_done),
      .rsp_data   (eng_dout),
      .busy       (kdf_busy),
      .sess       (kdf_sess),
      .out_wr     (kdf_out_wr),
      .out_index  (kdf_out_index),
      .out_data   (kdf_out_data),
      .commit     (kdf_commit)
  );

  // fixed-priority arbiter
  assign sts_flush = rrc_abort || srst || cmd_zero;
  assign s1_free = !s1_vld_q || s1_issue;
  assign gnt_sts_run = run && sts_key_req && !sts_flush && s1_free;
  assign gnt_rrc_run = run && rrc_key_req && !rrc_pend_q && s1_free && !gnt_sts_run;
  assign gnt_kdf = run && kdf_req && !kdf_abort && s1_free && !gnt_sts_run && !gnt_rrc_run;

  // requests during zeroization are answered with an error the next cycle
  assign gnt_sts_zero = zeroizing && sts_key_req && !sts_flush;
  assign gnt_rrc_zero = zeroizing && rrc_key_req && !rrc_pend_q;

  assign key_sts_gnt = gnt_sts_run || gnt_sts_zero;
  assign key_rrc_gnt = gnt_rrc_run || gnt_rrc_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld_q <= 1'b0;
      s1_client_q <= NPL_CLIENT_STS;
      s1_tag_q <= {NPL_TAG_W{1'b0}};
      s1_sess_q <= {NPL_SESS_W{1'b0}};
      s1_kind_q <= NPL_KIND_STS;
      s1_ctr_q <= {NPL_CTR_W{1'b0}};
      s1_din_q <= {NPL_AES_W{1'b0}};
    end else if (wipe) begin
      s1_vld_q <= 1'b0;
      s1_client_q <= NPL_CLIENT_STS;
      s1_tag_q <= {NPL_TAG_W{1'b0}};
      s1_sess_q <= {NPL_SESS_W{1'b0}};
      s1_kind_q <= NPL_KIND_STS;
      s1_ctr_q <= {NPL_CTR_W{1'b0}};
      s1_din_q <= {NPL_AES_W{1'b0}};
    end else if (gnt_sts_run) begin
      s1_vld_q <= 1'b1;
      s1_client_q <= NPL_CLIENT_STS;
      s1_tag_q <= sts_key_tag;
      s1_sess_q <= sts_key_sess;
      s1_kind_q <= NPL_KIND_STS;
      s1_ctr_q <= sts_key_ctr;
      s1_din_q <= {NPL_AES_W{1'b0}};
    end else if (gnt_rrc_run) begin
      s1_vld_q <= 1'b1;
      s1_client_q <= NPL_CLIENT_RRC;
      s1_tag_q <= {NPL_CLIENT_RRC, 1'b0};
      s1_sess_q <= rrc_key_sess;
      s1_kind_q <= rrc_key_kind;
      s1_ctr_q <= {NPL_CTR_W{1'b0}};
      s1_din_q <= rrc_key_din;
    end else if (gnt_kdf) begin
      s1_vld_q <= 1'b1;
      s1_client_q <= NPL_CLIENT_KDF;
      s1_tag_q <= {NPL_CLIENT_KDF, 1'b0};
      s1_sess_q <= kdf_sess;
      s1_kind_q <= NPL_KIND_STS;
      s1_ctr_q <= {NPL_CTR_W{1'b0}};
      s1_din_q <= kdf_din;
    end else if (s1_issue) begin
      s1_vld_q <= 1'b0;
    end
  end

  // issue checks: active set, session range and the strictly increasing counter
  assign s1_is_sts = (s1_client_q == NPL_CLIENT_STS);
  assign s1_is_rrc = (s1_client_q == NPL_CLIENT_RRC);
  assign s1_is_kdf = (s1_client_q == NPL_CLIENT_KDF);
  assign s1_sess_ok = ({1'b0, s1_sess_q} < SESS_LIMIT);
  assign s1_ok = s1_is_kdf ||
      (s1_sess_ok && rd_active && (!s1_is_sts || !rd_served || (s1_ctr_q > rd_floor)));
  assign s1_drop_now = (s1_is_sts && sts_flush) || (s1_is_kdf && kdf_abort);
  assign eng_ready = !eng_busy || eng_last;
  assign s1_issue = s1_vld_q && (s1_drop_now || (s1_ok ? eng_ready : !eng_busy));
  assign s1_refuse = s1_issue && !s1_ok && !s1_drop_now;
  assign eng_start = s1_issue && s1_ok && !s1_drop_now;

  // a flushed block still consumes its counter
  assign ctr_wr = s1_issue && s1_is_sts && s1_ok;

  assign eng_key = s1_is_kdf ? root_key : rd_key;
  assign eng_din = s1_is_sts ? {rd_upper, s1_ctr_q} : s1_din_q;

  npl_key_aes u_aes (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(wipe),
      .start(eng_start && run),
      .key  (eng_key),
      .din  (eng_din),
      .busy (eng_busy),
      .last (eng_last),
      .dout (eng_dout)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ej_client_q <= NPL_CLIENT_STS;
      ej_drop_q <= 1'b0;
      ej_tag_q <= {NPL_TAG_W{1'b0}};
    end else if (wipe) begin
      ej_client_q <= NPL_CLIENT_STS;
      ej_drop_q <= 1'b0;
      ej_tag_q <= {NPL_TAG_W{1'b0}};
    end else if (eng_start) begin
      ej_client_q <= s1_client_q;
      ej_drop_q <= 1'b0;
      ej_tag_q <= s1_tag_q;
    end else if (ej_drop_now) begin
      ej_drop_q <= 1'b1;
    end
  end

  assign ej_drop_now = ej_drop_q || ((ej_client_q == NPL_CLIENT_STS) && sts_flush) ||
      ((ej_client_q == NPL_CLIENT_KDF) && kdf_abort);
  assign sts_done = eng_last && (ej_client_q == NPL_CLIENT_STS) && !ej_drop_now;
  assign rrc_done = eng_last && (ej_client_q == NPL_CLIENT_RRC);
  assign kdf_done = eng_last && (ej_client_q == NPL_CLIENT_KDF) && !ej_drop_now && run;

  // sts responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_vld_q <= 1'b0;
      sts_err_q <= 1'b0;
      sts_tag_q <= {NPL_TAG_W{1'b0}};
      sts_blk_q <= {NPL_AES_W{1'b0}};
    end else if (wipe) begin
      sts_vld_q <= 1'b0;
      sts_err_q <= gnt_sts_zero;
      sts_tag_q <= sts_key_tag;
      sts_blk_q <= {NPL_AES_W{1'b0}};
    end else begin
      sts_vld_q <= sts_done;
      sts_err_q <= s1_refuse && s1_is_sts;
      if (sts_done) begin
        sts_tag_q <= ej_tag_q;
        sts_blk_q <= eng_dout;
      end else if (s1_refuse && s1_is_sts) begin
        sts_tag_q <= s1_tag_q;
      end
    end
  end

  assign key_sts_vld = sts_vld_q;
  assign key_sts_err = sts_err_q;
  assign key_sts_tag = sts_tag_q;
  assign key_sts_blk = sts_blk_q;

  // rrc responses, one request in flight; zeroization answers it with an error
  assign rrc_kill = cmd_zero && rrc_pend_q;
  assign rrc_resp = rrc_done || (s1_refuse && s1_is_rrc) || rrc_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrc_vld_q  <= 1'b0;
      rrc_err_q  <= 1'b0;
      rrc_dout_q <= {NPL_AES_W{1'b0}};
      rrc_pend_q <= 1'b0;
    end else if (wipe) begin
      rrc_vld_q  <= 1'b0;
      rrc_err_q  <= rrc_kill || gnt_rrc_zero;
      rrc_dout_q <= {NPL_AES_W{1'b0}};
      rrc_pend_q <= 1'b0;
    end else begin
      rrc_vld_q <= rrc_done;
      rrc_err_q <= s1_refuse && s1_is_rrc;
      if (rrc_done) rrc_dout_q <= eng_dout;
      if (gnt_rrc_run) rrc_pend_q <= 1'b1;
      else if (rrc_resp) rrc_pend_q <= 1'b0;
    end
  end

  assign key_rrc_vld = rrc_vld_q;
  assign key_rrc_err = rrc_err_q;
  assign key_rrc_dout = rrc_dout_q;

  // host commands
  assign cmd_derive = cmd_key && (cfg_op == NPL_KEY_OP_DERIVE);
  assign cmd_floor = cmd_key && (cfg_op == NPL_KEY_OP_FLOOR);
  assign cmd_sess_ok = ({1'b0, cfg_sess} < SESS_LIMIT);

  always @(*) begin
    cmd_cause = NPL_KEY_ERR_NONE;
    if (wipe) cmd_cause = NPL_KEY_ERR_ZEROIZED;
    else if (!cmd_sess_ok) cmd_cause = NPL_KEY_ERR_SESSION;
    else if (cmd_derive && kdf_busy) cmd_cause = NPL_KEY_ERR_BUSY;
    else if (cmd_derive && hif_key_wr) cmd_cause = NPL_KEY_ERR_ROOT_CHANGED;
    else if (cmd_derive && !root_valid) cmd_cause = NPL_KEY_ERR_NO_ROOT;
    else if (cmd_derive && !epoch_fresh) cmd_cause = NPL_KEY_ERR_EPOCH;
    else if (cmd_floor && !floor_active) cmd_cause = NPL_KEY_ERR_NO_KEY;
  end

  assign kdf_start = cmd_derive && (cmd_cause == NPL_KEY_ERR_NONE);
  assign floor_wr = cmd_floor && (cmd_cause == NPL_KEY_ERR_NONE) &&
      (!floor_served || (cfg_floor > floor_value));

  // a derivation cut short by zeroization or a root-key write
  assign kdf_cut = kdf_busy && (cmd_zero || kdf_abort);

  assign sts_refused = (s1_refuse && s1_is_sts) || gnt_sts_zero;
  assign rrc_refused = (s1_refuse && s1_is_rrc) || gnt_rrc_zero || rrc_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_done_q <= 1'b0;
      evt_err_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= 1'b0;
      cause_q <= NPL_KEY_ERR_NONE;
      cmd_sess_q <= {NPL_SESS_W{1'b0}};
      sts_ref_q <= {NPL_KEY_ST_REF_W{1'b0}};
      rrc_ref_q <= {NPL_KEY_ST_REF_W{1'b0}};
    end else begin
      evt_done_q <= kdf_commit || (cmd_floor && (cmd_cause == NPL_KEY_ERR_NONE));
      evt_err_q  <= (cmd_key && (cmd_cause != NPL_KEY_ERR_NONE)) || kdf_cut;
      if (cmd_key) begin
        done_q <= cmd_floor && (cmd_cause == NPL_KEY_ERR_NONE);
        err_q <= (cmd_cause != NPL_KEY_ERR_NONE);
        cmd_sess_q <= cfg_sess;
      end else if (kdf_commit) begin
        done_q <= 1'b1;
      end else if (kdf_cut) begin
        err_q <= 1'b1;
      end
      if (kdf_cut) cause_q <= cmd_zero ? NPL_KEY_ERR_ZEROIZED : NPL_KEY_ERR_ROOT_CHANGED;
      else if (cmd_key && (cmd_cause != NPL_KEY_ERR_NONE)) cause_q <= cmd_cause;
      else if (s1_refuse && s1_is_sts)
        cause_q <= rd_active ? NPL_KEY_ERR_STS_COUNTER : NPL_KEY_ERR_STS_NO_KEY;
      else if (s1_refuse && s1_is_rrc) cause_q <= NPL_KEY_ERR_RRC_NO_KEY;
      if (sts_refused && (sts_ref_q != REF_MAX)) sts_ref_q <= sts_ref_q + 1'b1;
      if (rrc_refused && (rrc_ref_q != REF_MAX)) rrc_ref_q <= rrc_ref_q + 1'b1;
    end
  end

  assign key_evt_done = evt_done_q;
  assign key_evt_err = evt_err_q;
  assign key_zeroizing = zeroizing;
  assign key_ready = act_valid & ~exhausted & {SESSIONS{!zeroizing}};

  // status words
  assign key_stat[NPL_KEY_ST_BUSY] = kdf_busy;
  assign key_stat[NPL_KEY_ST_DONE] = done_q;
  assign key_stat[NPL_KEY_ST_ERR] = err_q;
  assign key_stat[NPL_KEY_ST_ZEROIZING] = zeroizing;
  assign key_stat[NPL_KEY_ST_ROOT] = root_valid;
  assign key_stat[NPL_KEY_ST_CAUSE_LSB-1:NPL_KEY_ST_ROOT+1] = 3'd0;
  assign key_stat[NPL_KEY_ST_CAUSE_LSB+:NPL_KEY_ST_CAUSE_W] = cause_q;
  assign key_stat[NPL_KEY_ST_SESS_LSB-1:NPL_KEY_ST_CAUSE_LSB+NPL_KEY_ST_CAUSE_W] = 4'd0;
  assign key_stat[NPL_KEY_ST_SESS_LSB+:NPL_SESS_W] = cmd_sess_q;
  assign key_stat[31:NPL_KEY_ST_SESS_LSB+NPL_SESS_W] = 13'd0;
  assign key_stat[NPL_KEY_ST_READY_LSB+:SESSIONS] = key_ready;
  assign key_stat[NPL_KEY_ST_PEND_LSB+:SESSIONS] = pend_valid;
  assign key_stat[NPL_KEY_ST_ACT_LSB+:SESSIONS] = act_valid;
  assign key_stat[63:NPL_KEY_ST_ACT_LSB+8] = 8'd0;
  assign key_stat[NPL_KEY_ST_EXH_LSB+:SESSIONS] = exhausted;
  assign key_stat[95:NPL_KEY_ST_EXH_LSB+8] = 24'd0;

  generate
    if (SESSIONS < 8) begin : g_stat_pad
      assign key_stat[NPL_KEY_ST_READY_LSB+SESSIONS+:8-SESSIONS] = {(8 - SESSIONS) {1'b0}};
      assign key_stat[NPL_KEY_ST_PEND_LSB+SESSIONS+:8-SESSIONS]  = {(8 - SESSIONS) {1'b0}};
      assign key_stat[NPL_KEY_ST_ACT_LSB+SESSIONS+:8-SESSIONS]   = {(8 - SESSIONS) {1'b0}};
      assign key_stat[NPL_KEY_ST_EXH_LSB+SESSIONS+:8-SESSIONS]   = {(8 - SESSIONS) {1'b0}};
    end
  endgenerate
  assign key_stat[NPL_KEY_ST_STS_REF_LSB+:NPL_KEY_ST_REF_W] = sts_ref_q;
  assign key_stat[NPL_KEY_ST_RRC_REF_LSB+:NPL_KEY_ST_REF_W] = rrc_ref_q;

endmodule
