// lanes and time units
localparam NPL_LANES = 8;
localparam NPL_LANE_W = 3;
localparam NPL_TS_W = 40;
localparam NPL_TICK_CHIP_LOG2 = 7;
localparam NPL_TICK_CYCLE = 1024;
localparam NPL_CYC_W = NPL_TS_W - 10;

// datapath widths
localparam NPL_FE_W = 10;
localparam NPL_TRK_W = 10;
localparam NPL_MF_W = 18;
localparam NPL_D_W = 24;
localparam NPL_ZK_W = 22;
localparam NPL_CIR_W = 16;
localparam NPL_EXP_W = 4;
localparam NPL_TAP_W = 10;
localparam NPL_FRAC_W = 7;
localparam NPL_POW_W = 16;
localparam NPL_PPM_W = 16;
localparam NPL_GAIN_W = 6;
localparam NPL_TRIM_W = 8;
localparam NPL_BIN_W = 5;
localparam NPL_SOFT_W = 4;
localparam NPL_RAKE_N = 16;
localparam NPL_RAKE_W = 8;

// ternary chips: 00 zero, 01 plus one, 11 minus one
localparam NPL_TERN_W = 2;
localparam [1:0] NPL_TERN_ZERO = 2'b00;
localparam [1:0] NPL_TERN_POS = 2'b01;
localparam [1:0] NPL_TERN_NEG = 2'b11;

// frame format limits
localparam NPL_CODE_MAX = 127;
localparam NPL_SFD_MAX = 16;
localparam NPL_STS_PULSES_MAX = 127;
localparam NPL_STS_MAP_N = 128;
localparam NPL_STS_MAP_W = 7;
localparam NPL_DATA_PULSES = 16;
localparam NPL_DATA_CYCLES = 16;
localparam [15:0] NPL_DATA_PATTERN = 16'b0010_1100_1110_1010;
localparam NPL_PHR_W = 16;
localparam NPL_PAY_MAX = 127;
localparam NPL_TXBUF_WORDS = 32;
localparam NPL_RXBUF_WORDS = 32;
localparam NPL_CONV_TAIL = 6;
localparam [6:0] NPL_CONV_G0 = 7'o133;
localparam [6:0] NPL_CONV_G1 = 7'o171;
localparam [15:0] NPL_CRC_POLY = 16'h1021;
localparam [15:0] NPL_CRC_INIT = 16'h0000;

// receive phases, owned by the sfd unit
localparam NPL_PH_W = 3;
localparam [2:0] NPL_PH_IDLE = 3'd0;
localparam [2:0] NPL_PH_SEARCH = 3'd1;
localparam [2:0] NPL_PH_LOCK = 3'd2;
localparam [2:0] NPL_PH_ACCUM = 3'd3;
localparam [2:0] NPL_PH_STS = 3'd4;
localparam [2:0] NPL_PH_GAP = 3'd5;
localparam [2:0] NPL_PH_DATA = 3'd6;

// matched filter modes
localparam NPL_MF_MODE_W = 2;
localparam [1:0] NPL_MF_OFF = 2'd0;
localparam [1:0] NPL_MF_PRE = 2'd1;
localparam [1:0] NPL_MF_STS = 2'd2;
localparam [1:0] NPL_MF_DATA = 2'd3;

// cir banks
localparam NPL_BANK_PRE = 1'b0;
localparam NPL_BANK_STS = 1'b1;

// symbol classes
localparam NPL_CLASS_W = 2;
localparam [1:0] NPL_CLASS_ZERO = 2'b00;
localparam [1:0] NPL_CLASS_POS = 2'b01;
localparam [1:0] NPL_CLASS_NEG = 2'b11;

// aes clients and request tags
localparam NPL_AES_W = 128;
localparam NPL_TAG_W = 3;
localparam [1:0] NPL_CLIENT_STS = 2'd0;
localparam [1:0] NPL_CLIENT_RRC = 2'd1;
localparam [1:0] NPL_CLIENT_KDF = 2'd2;
localparam NPL_KIND_W = 2;
localparam [1:0] NPL_KIND_STS = 2'd0;
localparam [1:0] NPL_KIND_HOP = 2'd1;
localparam [1:0] NPL_KIND_CONT = 2'd2;
localparam NPL_CTR_W = 32;
localparam NPL_EPOCH_W = 32;
localparam NPL_SESS_W = 3;

// record types
localparam NPL_RTYPE_W = 4;
localparam [3:0] NPL_RTYPE_RX = 4'd1;
localparam [3:0] NPL_RTYPE_TX = 4'd2;
localparam [3:0] NPL_RTYPE_RANGE = 4'd3;
localparam [3:0] NPL_RTYPE_SKIP = 4'd4;
localparam [3:0] NPL_RTYPE_ERR = 4'd5;

// status codes
localparam NPL_STAT_W = 4;
localparam [3:0] NPL_ST_OK = 4'd0;
localparam [3:0] NPL_ST_NO_FRAME = 4'd1;
localparam [3:0] NPL_ST_SFD_TIMEOUT = 4'd2;
localparam [3:0] NPL_ST_CRC_ERROR = 4'd3;
localparam [3:0] NPL_ST_STS_FAIL = 4'd4;
localparam [3:0] NPL_ST_ABORTED = 4'd5;
localparam [3:0] NPL_ST_TX_LATE = 4'd6;
localparam [3:0] NPL_ST_KEY_NOT_READY = 4'd7;
localparam [3:0] NPL_ST_SKIPPED = 4'd8;
localparam [3:0] NPL_ST_PHR_ERROR = 4'd9;
localparam [3:0] NPL_ST_TX_UNDERRUN = 4'd10;
localparam [3:0] NPL_ST_CFG_ERR = 4'd11;
localparam [3:0] NPL_ST_AUTH_FAIL = 4'd12;
localparam [3:0] NPL_ST_SLOT_MISSED = 4'd13;
localparam [3:0] NPL_ST_RETRY_LIMIT = 4'd14;

// per-unit register blocks
localparam NPL_CFG_WORDS = 8;
localparam NPL_CFG_BITS = NPL_CFG_WORDS * 32;
localparam NPL_STS_WORDS = 4;
localparam NPL_STS_BITS = NPL_STS_WORDS * 32;
localparam NPL_SESS_WORDS = 8;
localparam NPL_SESS_BITS = NPL_SESS_WORDS * 32;

// commands, one-cycle pulses from the host interface
localparam NPL_CMD_W = 8;
localparam NPL_CMD_SRST = 0;
localparam NPL_CMD_ABORT = 1;
localparam NPL_CMD_ZEROIZE = 2;
localparam NPL_CMD_TX_ARM = 3;
localparam NPL_CMD_RX_ARM = 4;
localparam NPL_CMD_KDF = 5;
localparam NPL_CMD_TRIM_LOAD = 6;
localparam NPL_CMD_SESS_START = 7;

// sts check outcome
localparam NPL_STS_CHK_W = 2;
localparam [1:0] NPL_STS_CHK_NONE = 2'd0;
localparam [1:0] NPL_STS_CHK_PASS = 2'd1;
localparam [1:0] NPL_STS_CHK_FAIL = 2'd2;
localparam [1:0] NPL_STS_CHK_UNVERIFIED = 2'd3;

// source of the clock-offset estimate
localparam NPL_PPM_SRC_W = 2;
localparam [1:0] NPL_PPM_SRC_COARSE = 2'd0;
localparam [1:0] NPL_PPM_SRC_FINE = 2'd1;
localparam [1:0] NPL_PPM_SRC_FIT = 2'd2;
