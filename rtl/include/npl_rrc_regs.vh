// config words
localparam NPL_RRC_W_OP = 0;
localparam NPL_RRC_W_TX_TIME_LO = 1;
localparam NPL_RRC_W_TX_TIME_HI = 2;
localparam NPL_RRC_W_RX_TIME_LO = 3;
localparam NPL_RRC_W_RX_TIME_HI = 4;
localparam NPL_RRC_W_RX_TIMEOUT = 5;
localparam NPL_RRC_W_STS_CTR = 6;

// op word fields
localparam NPL_RRC_OP_SESS_LSB = 0;
localparam NPL_RRC_OP_TX_IMM = 8;
localparam NPL_RRC_OP_RX_IMM = 9;

localparam [NPL_CFG_BITS-1:0] NPL_RRC_CFG_RESET = {NPL_CFG_BITS{1'b0}};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_RRC_CFG_MASK = {
  32'h0000_0107,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0000_00FF,
  32'hFFFF_FFFF,
  32'h0000_00FF,
  32'hFFFF_FFFF,
  32'h0000_0307
};

// status words
localparam NPL_RRC_S_STATE = 0;
localparam NPL_RRC_S_REFUSED = 1;
localparam NPL_RRC_S_RECORDS = 2;
localparam NPL_RRC_S_ABORTS = 3;

// state word fields
localparam NPL_RRC_ST_STATE_LSB = 0;
localparam NPL_RRC_ST_STATE_W = 3;
localparam NPL_RRC_ST_BUSY = 4;
localparam NPL_RRC_ST_RX_ON = 5;
localparam NPL_RRC_ST_LAST_STAT_LSB = 8;
localparam NPL_RRC_ST_LAST_TYPE_LSB = 12;
localparam NPL_RRC_ST_RSV_LSB = 16;
localparam NPL_RRC_ST_RSV_W = 8;

// refused word fields
localparam NPL_RRC_RF_BUSY_LSB = 0;
localparam NPL_RRC_RF_OVERRUN_LSB = 16;
localparam NPL_RRC_CNT_W = 16;

// session table words
localparam NPL_SESS_W_CTRL = 0;
localparam NPL_SESS_W_BLK_START_LO = 1;
localparam NPL_SESS_W_BLK_START_HI = 2;
localparam NPL_SESS_W_BLK_LEN = 3;
localparam NPL_SESS_W_SLOT_LEN = 4;
localparam NPL_SESS_W_REPLY = 5;
localparam NPL_SESS_W_RESP_ID = 6;

// session control word fields
localparam NPL_SESS_ENABLE = 0;
localparam NPL_SESS_ROLE = 1;
localparam NPL_SESS_HOP = 2;
localparam NPL_SESS_CONT = 3;
localparam NPL_SESS_REPORT = 4;
localparam NPL_SESS_RETRY_LSB = 8;
localparam NPL_SESS_RETRY_W = 4;
localparam NPL_SESS_DRIFT_LSB = 16;
localparam NPL_SESS_DRIFT_W = 5;
localparam NPL_SESS_ID_LSB = 24;
localparam NPL_SESS_ID_W = 8;

// block start high word fields
localparam NPL_SESS_ROUNDS_LSB = 8;
localparam NPL_SESS_ROUNDS_W = 5;
localparam NPL_SESS_SLOTS_LSB = 16;
localparam NPL_SESS_SLOTS_W = 4;
localparam NPL_SESS_CSLOTS_LSB = 24;
localparam NPL_SESS_CSLOTS_W = 4;

// sts counter fields
localparam NPL_CTR_BLK_LSB = 16;
localparam NPL_CTR_ROUND_LSB = 11;
localparam NPL_CTR_SLOT_LSB = 7;
localparam NPL_CTR_AES_LSB = 0;

// operation kinds between the round controller and its sequencer
localparam [1:0] NPL_OPK_TX = 2'd0;
localparam [1:0] NPL_OPK_RX = 2'd1;
localparam [1:0] NPL_OPK_REC = 2'd2;

// ranging messages
localparam NPL_MSG_WORDS = 6;
localparam [7:0] NPL_MSG_POLL = 8'd1;
localparam [7:0] NPL_MSG_RESP = 8'd2;
localparam [7:0] NPL_MSG_FINAL = 8'd3;
localparam [7:0] NPL_MSG_REPORT = 8'd4;
localparam [6:0] NPL_MSG_LEN_POLL = 7'd4;
localparam [6:0] NPL_MSG_LEN_RESP = 7'd8;
localparam [6:0] NPL_MSG_LEN_FINAL = 7'd24;
localparam [6:0] NPL_MSG_LEN_REPORT = 7'd16;

// session table word 7 fields
localparam NPL_SESS_W_WIN = 7;
localparam NPL_SESS_MARGIN_LSB = 0;
localparam NPL_SESS_MARGIN_W = 16;
localparam NPL_SESS_BLK_INDEX_LSB = 16;
localparam NPL_SESS_BLK_INDEX_W = 16;

// config word 7: session abort
localparam NPL_RRC_W_ABORT = 7;
localparam NPL_RRC_ABORT_SESS_LSB = 0;
localparam NPL_RRC_ABORT_ONE = 8;

// exchange word of a RANGE record
localparam NPL_RANGE_X_ROUND_LSB = 16;
localparam NPL_RANGE_X_NLOS = 24;
localparam NPL_RANGE_X_MPATH = 25;
localparam NPL_RANGE_X_CLIP = 26;
localparam NPL_RANGE_X_ROLE = 27;
localparam NPL_RANGE_X_ATTEMPT_LSB = 28;

// schedule
localparam NPL_RRC_ARM_LEAD = 64;
// cycles from the last chip of a frame received in one slot to the end of its operation
// and the hand-over of the next, which REPLY less the lead must hold
localparam NPL_RRC_RX_END = 640;
localparam [7:0] NPL_RRC_RANGE_RESERVE = 8'd8;
localparam [7:0] NPL_RRC_SKIP_RESERVE = 8'd2;
localparam [7:0] NPL_RRC_MISS_RESERVE = 8'd1;
