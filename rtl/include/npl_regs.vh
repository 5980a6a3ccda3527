// global registers, byte addresses
localparam NPL_ADDR_W = 16;
localparam [15:0] NPL_REG_ID = 16'h0000;
localparam [15:0] NPL_REG_PARAM = 16'h0004;
localparam [15:0] NPL_REG_CTRL = 16'h0008;
localparam [15:0] NPL_REG_STATUS = 16'h000C;
localparam [15:0] NPL_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] NPL_REG_IRQ_MASK = 16'h0014;
localparam [15:0] NPL_REG_TIME_LO = 16'h0018;
localparam [15:0] NPL_REG_TIME_HI = 16'h001C;
localparam [15:0] NPL_REG_FIFO_DATA = 16'h0020;
localparam [15:0] NPL_REG_FIFO_LEVEL = 16'h0024;
localparam [15:0] NPL_REG_OVERRUN = 16'h0028;
localparam [15:0] NPL_REG_CIR_EXP = 16'h002C;

localparam [31:0] NPL_ID_VALUE = 32'h4E50_4C31;

// param register fields
localparam NPL_PARAM_SESSIONS_LSB = 0;
localparam NPL_PARAM_SESSIONS_W = 4;
localparam NPL_PARAM_TAPS_LSB = 4;
localparam NPL_PARAM_TAPS_W = 11;
localparam NPL_PARAM_ADC_LSB = 16;
localparam NPL_PARAM_ADC_W = 4;

// status register fields
localparam NPL_STATUS_SRST = 0;
localparam NPL_STATUS_BUSY = 1;
localparam NPL_STATUS_ZEROIZE = 2;
localparam NPL_STATUS_OVERRUN = 3;
localparam NPL_STATUS_EMPTY = 4;
localparam NPL_STATUS_LOCK = 5;

// interrupt bits
localparam NPL_IRQ_W = 8;
localparam NPL_IRQ_RECORD = 0;
localparam NPL_IRQ_OVERRUN = 1;
localparam NPL_IRQ_TX_DONE = 2;
localparam NPL_IRQ_RX_DONE = 3;
localparam NPL_IRQ_KEY_DONE = 4;
localparam NPL_IRQ_KEY_ERR = 5;
localparam NPL_IRQ_CLIP = 6;
localparam NPL_IRQ_SRST_DONE = 7;

// fifo level register fields
localparam NPL_FIFO_USED_LSB = 0;
localparam NPL_FIFO_FREE_LSB = 16;
localparam NPL_FIFO_LEVEL_W = 10;
localparam NPL_FIFO_DEPTH = 512;

// unit register blocks: config words at +0x00, status words at +0x20
localparam [15:0] NPL_UNIT_BASE = 16'h0100;
localparam [15:0] NPL_UNIT_STRIDE = 16'h0040;
localparam [15:0] NPL_UNIT_STS_OFS = 16'h0020;
localparam NPL_UNIT_FE = 0;
localparam NPL_UNIT_TRK = 1;
localparam NPL_UNIT_ACQ = 2;
localparam NPL_UNIT_CIR = 3;
localparam NPL_UNIT_SFD = 4;
localparam NPL_UNIT_FP = 5;
localparam NPL_UNIT_STS = 6;
localparam NPL_UNIT_PAY = 7;
localparam NPL_UNIT_TX = 8;
localparam NPL_UNIT_RRC = 9;
localparam NPL_UNIT_KEY = 10;
localparam NPL_UNIT_FRM = 11;
localparam NPL_UNITS = 12;

// session table, write-only root key, buffers and tables
localparam [15:0] NPL_SESS_BASE = 16'h0400;
localparam [15:0] NPL_SESS_STRIDE = 16'h0020;
localparam [15:0] NPL_ROOT_KEY_BASE = 16'h0600;
localparam [15:0] NPL_TXBUF_BASE = 16'h0800;
localparam [15:0] NPL_CODE_TBL_BASE = 16'h0C00;
localparam [15:0] NPL_SFD_TBL_BASE = 16'h0C40;
localparam [15:0] NPL_STS_MAP_BASE = 16'h0C80;
localparam [15:0] NPL_CIR_PRE_BASE = 16'h4000;
localparam [15:0] NPL_CIR_STS_BASE = 16'h5000;

// frame format block, shared by transmitter and receiver
localparam NPL_FRM_K_LSB = 0;
localparam NPL_FRM_K_W = 7;
localparam NPL_FRM_LLOG2_LSB = 8;
localparam NPL_FRM_LLOG2_W = 3;
localparam NPL_FRM_NPRE_LSB = 16;
localparam NPL_FRM_NPRE_W = 8;
localparam NPL_FRM_NSFD_LSB = 24;
localparam NPL_FRM_NSFD_W = 5;
localparam NPL_FRM_NSTS_LSB = 32;
localparam NPL_FRM_NSTS_W = 7;
localparam NPL_FRM_RATIO_LSB = 64;
localparam NPL_FRM_RATIO_W = 16;
localparam [NPL_CFG_BITS-1:0] NPL_FRM_CFG_RESET = {
  160'd0,
  32'd5041,
  32'd16,
  32'h0840_027F
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_FRM_CFG_MASK = {
  160'd0,
  32'h0000_FFFF,
  32'h0000_007F,
  32'h1FFF_077F
};
