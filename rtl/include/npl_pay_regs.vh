// config word 0: transmit payload length in bytes
localparam NPL_PAY_CFG_TXLEN_LSB = 0;
localparam NPL_PAY_CFG_TXLEN_W = 7;

// config word 1: right shift of the rake sum before the soft bit is clipped
localparam NPL_PAY_CFG_SHIFT_LSB = 32;
localparam NPL_PAY_CFG_SHIFT_W = 5;
localparam [NPL_PAY_CFG_SHIFT_W-1:0] NPL_PAY_SHIFT_RESET = 5'd16;

// config word 1: rake follows the sampling phase of the data
localparam NPL_PAY_CFG_TRACK = 40;

// config word 1: proportional and integral gains of the carrier phase loop, KP 0 turns it off
localparam NPL_PAY_CFG_KP_LSB = 41;
localparam NPL_PAY_CFG_KP_W = 8;
localparam [NPL_PAY_CFG_KP_W-1:0] NPL_PAY_KP_RESET = 8'd64;
localparam NPL_PAY_CFG_KI_LSB = 49;
localparam NPL_PAY_CFG_KI_W = 8;
localparam [NPL_PAY_CFG_KI_W-1:0] NPL_PAY_KI_RESET = 8'd64;

localparam [NPL_CFG_BITS-1:0] NPL_PAY_CFG_RESET = {
  {(NPL_CFG_BITS - NPL_PAY_CFG_KI_LSB - NPL_PAY_CFG_KI_W) {1'b0}},
  NPL_PAY_KI_RESET,
  NPL_PAY_KP_RESET,
  1'b1,
  {(NPL_PAY_CFG_TRACK - NPL_PAY_CFG_SHIFT_LSB - NPL_PAY_CFG_SHIFT_W) {1'b0}},
  NPL_PAY_SHIFT_RESET,
  {NPL_PAY_CFG_SHIFT_LSB{1'b0}}
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_PAY_CFG_MASK = {
  192'd0,
  32'h01FF_FF1F,
  32'h0000_007F
};

// status word 0: codec state and the last frame's outcome
localparam NPL_PAY_ST_TX_BUSY = 0;
localparam NPL_PAY_ST_RX_BUSY = 1;
localparam NPL_PAY_ST_PHR_OK = 2;
localparam NPL_PAY_ST_CRC_OK = 3;
localparam NPL_PAY_ST_STS_START = 4;
localparam NPL_PAY_ST_RX_LEN_LSB = 8;
localparam NPL_PAY_ST_PHR_LSB = 16;

// status word 1: decoded frames and crc failures; word 2: phr failures
localparam NPL_PAY_ST_FRAMES_LSB = 32;
localparam NPL_PAY_ST_CRC_ERR_LSB = 48;
localparam NPL_PAY_ST_PHR_ERR_LSB = 64;
localparam NPL_PAY_ST_COUNT_W = 16;

// soft bits: two's complement, positive for coded bit 0
localparam NPL_PAY_SOFT_LIMIT = 7;
localparam NPL_PAY_STEP_W = 11;
localparam NPL_PAY_PHR_STEPS = NPL_PHR_W + NPL_CONV_TAIL;
