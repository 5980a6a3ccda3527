// record header word
localparam NPL_REC_TYPE_LSB = 28;
localparam NPL_REC_STATUS_LSB = 24;
localparam NPL_REC_SESS_LSB = 16;
localparam NPL_REC_SEQ_LSB = 8;
localparam NPL_REC_SEQ_W = 8;
localparam NPL_REC_LEN_LSB = 0;
localparam NPL_REC_LEN_W = 8;

// rx record, words after the header
localparam NPL_RX_W_TS_LO = 0;
localparam NPL_RX_W_TS_HI = 1;
localparam NPL_RX_W_FP = 2;
localparam NPL_RX_W_POW = 3;
localparam NPL_RX_W_STS = 4;
localparam NPL_RX_W_PHR = 5;
localparam NPL_RX_FIXED_WORDS = 6;
localparam NPL_RX_MAX_WORDS = NPL_RX_FIXED_WORDS + NPL_RXBUF_WORDS;

// ts_hi word: timestamp bits 39:32, flags, ppm
localparam NPL_RX_TSHI_LSB = 0;
localparam NPL_RX_FLAG_STS_FAIL = 8;
localparam NPL_RX_FLAG_CRC_ERR = 9;
localparam NPL_RX_FLAG_NLOS = 10;
localparam NPL_RX_FLAG_MPATH = 11;
localparam NPL_RX_FLAG_CLIP = 12;
localparam NPL_RX_FLAG_PHR_ERR = 13;
localparam NPL_RX_FLAG_FIT_FULL = 14;
localparam NPL_RX_PPM_LSB = 16;

// fp word: first-path tap, fraction, peak tap, sources
localparam NPL_RX_FP_TAP_LSB = 0;
localparam NPL_RX_FP_FRAC_LSB = 10;
localparam NPL_RX_FP_PEAK_LSB = 17;
localparam NPL_RX_FP_JOINT = 27;
localparam NPL_RX_STS_CHK_LSB = 28;
localparam NPL_RX_PPM_SRC_LSB = 30;

// pow word: first-path and peak power
localparam NPL_RX_POW_FP_LSB = 0;
localparam NPL_RX_POW_PEAK_LSB = 16;

// sts word: noise floor and sts minus preamble first path, signed ticks
localparam NPL_RX_STS_NOISE_LSB = 0;
localparam NPL_RX_STS_DELTA_LSB = 16;

// phr word: phr and received payload length
localparam NPL_RX_PHR_LSB = 0;
localparam NPL_RX_PHR_LEN_LSB = 16;

// tx record
localparam NPL_TX_W_TS_LO = 0;
localparam NPL_TX_W_TS_HI = 1;
localparam NPL_TX_WORDS = 2;

// ranging result record
localparam NPL_RANGE_W_TOF = 0;
localparam NPL_RANGE_W_RA = 1;
localparam NPL_RANGE_W_RB = 2;
localparam NPL_RANGE_W_DA = 3;
localparam NPL_RANGE_W_DB = 4;
localparam NPL_RANGE_W_XCHG = 5;
localparam NPL_RANGE_W_PEER = 6;
localparam NPL_RANGE_WORDS = 7;

// skipped and error records
localparam NPL_SKIP_W_INFO = 0;
localparam NPL_SKIP_WORDS = 1;
localparam NPL_ERR_W_INFO = 0;
localparam NPL_ERR_WORDS = 1;
