// config word 0
localparam NPL_STS_DELTA_MAX_LSB = 0;
localparam NPL_STS_DELTA_MAX_W = 16;
localparam NPL_STS_RATIO_LOG2_LSB = 16;
localparam NPL_STS_RATIO_LOG2_W = 4;

localparam [NPL_CFG_BITS-1:0] NPL_STS_CFG_RESET = {
  224'd0,
  32'h0002_0100
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_STS_CFG_MASK = {
  224'd0,
  32'h000F_FFFF
};

// status word 0
localparam NPL_STS_ST_BUSY = 0;
localparam NPL_STS_ST_DIR_TX = 1;
localparam NPL_STS_ST_KEY_ERR = 2;
localparam NPL_STS_ST_COEF_LATE = 3;
localparam NPL_STS_ST_CHK_DONE = 4;
localparam NPL_STS_ST_FAIL = 5;
localparam NPL_STS_ST_FAIL_DELTA = 6;
localparam NPL_STS_ST_FAIL_POWER = 7;
localparam NPL_STS_ST_STALE = 8;
localparam NPL_STS_ST_SEQ = 9;
localparam NPL_STS_ST_ALONE = 10;
localparam NPL_STS_ST_FAIL_PRESENCE = 11;
localparam NPL_STS_ST_UNVERIFIED = 12;

// status word 1: fp delta, word 2: next counter
localparam NPL_STS_ST_DELTA_LSB = 32;
localparam NPL_STS_ST_CTR_LSB = 64;
