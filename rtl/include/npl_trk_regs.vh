// word 0: estimator settings
localparam NPL_TRK_FIT_MIN_LSB = 0;
localparam NPL_TRK_FIT_MIN_W = 8;
localparam NPL_TRK_FINE_D8 = 16;
localparam NPL_TRK_FINE_PAIRS_LSB = 18;
localparam NPL_TRK_FINE_PAIRS_W = 2;
localparam NPL_TRK_ZK_SKIP_LSB = 20;
localparam NPL_TRK_ZK_SKIP_W = 4;
localparam NPL_TRK_LEAD_LSB = 24;
localparam NPL_TRK_LEAD_W = 4;
localparam NPL_TRK_LS_EN = 28;
localparam NPL_TRK_SLIP_EN = 29;

// word 1: oscillator frequency outside a frame, 2^-32 turn per sample
localparam NPL_TRK_FREQ_INIT_LSB = 32;
localparam NPL_TRK_FREQ_W = 24;

// word 2: crystal trim code, limits and automatic update
localparam NPL_TRK_TRIM_VALUE_LSB = 64;
localparam NPL_TRK_TRIM_MIN_LSB = 72;
localparam NPL_TRK_TRIM_MAX_LSB = 80;
localparam NPL_TRK_TRIM_AUTO = 88;

// word 3: trim codes per ppm, signed, 2^-8 code per ppm, and the largest step in codes
localparam NPL_TRK_TRIM_GAIN_LSB = 96;
localparam NPL_TRK_TRIM_GAIN_W = 16;
localparam NPL_TRK_TRIM_STEP_LSB = 112;
localparam NPL_TRK_TRIM_STEP_W = 8;

localparam [NPL_CFG_BITS-1:0] NPL_TRK_CFG_RESET = {
  128'd0,
  32'h0008_0000,
  32'h00FF_0080,
  32'h0000_0000,
  32'h3128_0028
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_TRK_CFG_MASK = {
  128'd0,
  32'h00FF_FFFF,
  32'h01FF_FFFF,
  32'h00FF_FFFF,
  32'h3FFD_00FF
};

// status word 0: ppm and flags, word 1: oscillator frequency, word 2: fit, word 3: trim and buffer
localparam NPL_TRK_ST_PPM_LSB = 0;
localparam NPL_TRK_ST_LOCKED = 16;
localparam NPL_TRK_ST_FINE_DONE = 17;
localparam NPL_TRK_ST_OVERFLOW = 18;
localparam NPL_TRK_ST_ZK_MISSED = 19;
localparam NPL_TRK_ST_SLIPS_LSB = 24;
localparam NPL_TRK_ST_FREQ_LSB = 32;
localparam NPL_TRK_ST_SLOPE_LSB = 64;
localparam NPL_TRK_ST_COUNT_LSB = 96;
localparam NPL_TRK_ST_FILL_LSB = 105;
localparam NPL_TRK_ST_TRIM_LSB = 112;
