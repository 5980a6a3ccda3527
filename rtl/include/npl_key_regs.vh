// config word 0: command operands
localparam NPL_KEY_CFG_SESS_LSB = 0;
localparam NPL_KEY_CFG_OP_LSB = 8;
localparam NPL_KEY_OP_DERIVE = 1'b0;
localparam NPL_KEY_OP_FLOOR = 1'b1;

// config word 1: key epoch, word 2: counter floor
localparam NPL_KEY_CFG_EPOCH_LSB = 32;
localparam NPL_KEY_CFG_FLOOR_LSB = 64;

// config word 3: block index from which a derived set is used
localparam NPL_KEY_CFG_ACT_BLOCK_LSB = 96;

localparam [NPL_CFG_BITS-1:0] NPL_KEY_CFG_RESET = {NPL_CFG_BITS{1'b0}};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_KEY_CFG_MASK = {
  128'd0,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0000_0107
};

// key kind beyond the three of the round controller
localparam [1:0] NPL_KEY_KIND_MSG = 2'd3;

// status word 0: command state
localparam NPL_KEY_ST_BUSY = 0;
localparam NPL_KEY_ST_DONE = 1;
localparam NPL_KEY_ST_ERR = 2;
localparam NPL_KEY_ST_ZEROIZING = 3;
localparam NPL_KEY_ST_ROOT = 4;
localparam NPL_KEY_ST_CAUSE_LSB = 8;
localparam NPL_KEY_ST_CAUSE_W = 4;
localparam NPL_KEY_ST_SESS_LSB = 16;

// status word 1: per-session ready, pending and active bits
localparam NPL_KEY_ST_READY_LSB = 32;
localparam NPL_KEY_ST_PEND_LSB = 40;
localparam NPL_KEY_ST_ACT_LSB = 48;

// status word 2: exhausted counters; word 3: refused requests
localparam NPL_KEY_ST_EXH_LSB = 64;
localparam NPL_KEY_ST_STS_REF_LSB = 96;
localparam NPL_KEY_ST_RRC_REF_LSB = 112;
localparam NPL_KEY_ST_REF_W = 16;

// error causes
localparam [3:0] NPL_KEY_ERR_NONE = 4'd0;
localparam [3:0] NPL_KEY_ERR_EPOCH = 4'd1;
localparam [3:0] NPL_KEY_ERR_BUSY = 4'd2;
localparam [3:0] NPL_KEY_ERR_NO_ROOT = 4'd3;
localparam [3:0] NPL_KEY_ERR_SESSION = 4'd4;
localparam [3:0] NPL_KEY_ERR_ZEROIZED = 4'd5;
localparam [3:0] NPL_KEY_ERR_ROOT_CHANGED = 4'd6;
localparam [3:0] NPL_KEY_ERR_NO_KEY = 4'd7;
localparam [3:0] NPL_KEY_ERR_STS_NO_KEY = 4'd8;
localparam [3:0] NPL_KEY_ERR_STS_COUNTER = 4'd9;
localparam [3:0] NPL_KEY_ERR_RRC_NO_KEY = 4'd10;

// zeroization window in cycles
localparam NPL_KEY_ZERO_CYCLES = 4;
