// config word 0
localparam NPL_TX_ANT_DELAY_LSB = 0;
localparam NPL_TX_ANT_DELAY_W = 16;

// config word 1
localparam NPL_TX_MARGIN_LSB = 32;
localparam NPL_TX_MARGIN_W = 10;
localparam NPL_TX_MARGIN_MIN = 10;

localparam [NPL_CFG_BITS-1:0] NPL_TX_CFG_RESET = {
  192'd0,
  32'd48,
  32'd0
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_TX_CFG_MASK = {
  192'd0,
  32'h0000_03FF,
  32'h0000_FFFF
};

// status word 0
localparam NPL_TX_ST_BUSY = 0;
localparam NPL_TX_ST_ACTIVE = 1;
localparam NPL_TX_ST_LATE = 2;
localparam NPL_TX_ST_STS_UNDERRUN = 3;
localparam NPL_TX_ST_PAY_UNDERRUN = 4;
localparam NPL_TX_ST_ARM_BUSY = 5;
localparam NPL_TX_ST_ABORTED = 6;
localparam NPL_TX_ST_CFG_ERR = 7;
localparam NPL_TX_ST_OFFSET_LSB = 8;
localparam NPL_TX_ST_OFFSET_W = 3;

// status words 1 and 2: tx_ts, word 3: start cycle
localparam NPL_TX_ST_TS_LSB = 32;
localparam NPL_TX_ST_START_LSB = 96;
