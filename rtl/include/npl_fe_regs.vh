// word 0: enables and update rates
localparam NPL_FE_DC_EN = 0;
localparam NPL_FE_NOTCH_EN = 1;
localparam NPL_FE_AGC_EN = 2;
localparam NPL_FE_DC_BLOCK_LSB = 4;
localparam NPL_FE_DC_BLOCK_W = 4;
localparam NPL_FE_DC_LEAK_LSB = 8;
localparam NPL_FE_DC_LEAK_W = 4;
localparam NPL_FE_NOTCH_BLOCK_LSB = 12;
localparam NPL_FE_NOTCH_BLOCK_W = 4;
localparam NPL_FE_NOTCH_MU_LSB = 16;
localparam NPL_FE_NOTCH_MU_W = 4;
localparam NPL_FE_NOTCH_KF_LSB = 20;
localparam NPL_FE_NOTCH_KF_W = 5;
localparam NPL_FE_NOTCH_MIN_LSB = 26;
localparam NPL_FE_NOTCH_MIN_W = 6;

// word 1: canceller start frequency, 2^-20 turn per sample
localparam NPL_FE_NOTCH_FREQ_LSB = 32;
localparam NPL_FE_NOTCH_FREQ_W = 20;

// word 2: clipping window and threshold
localparam NPL_FE_CLIP_WIN_LSB = 64;
localparam NPL_FE_CLIP_WIN_W = 4;
localparam NPL_FE_CLIP_THR_LSB = 80;
localparam NPL_FE_CLIP_THR_W = 16;

// word 3: gain band, mean power per complex sample
localparam NPL_FE_PWR_HIGH_LSB = 96;
localparam NPL_FE_PWR_LOW_LSB = 112;
localparam NPL_FE_PWR_W = 16;

// word 4: gain code limits and window
localparam NPL_FE_GAIN_INIT_LSB = 128;
localparam NPL_FE_GAIN_MIN_LSB = 136;
localparam NPL_FE_GAIN_MAX_LSB = 144;
localparam NPL_FE_AGC_WIN_LSB = 152;
localparam NPL_FE_AGC_WIN_W = 4;

localparam [NPL_CFG_BITS-1:0] NPL_FE_CFG_RESET = {
  96'd0,
  32'h0A3F_0020,
  32'h0100_0400,
  32'h0008_0008,
  32'h0000_0000,
  32'h6071_4341
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_FE_CFG_MASK = {
  96'd0,
  32'h0F3F_3F3F,
  32'hFFFF_FFFF,
  32'hFFFF_000F,
  32'h000F_FFFF,
  32'hFDFF_FFF7
};

// status word 0: clipping, word 1: gain and power, word 2: dc, word 3: canceller
localparam NPL_FE_ST_CLIP_CNT_LSB = 0;
localparam NPL_FE_ST_CLIP_WINS_LSB = 16;
localparam NPL_FE_ST_GAIN_LSB = 32;
localparam NPL_FE_ST_PWR_LSB = 48;
localparam NPL_FE_ST_DC_I_LSB = 64;
localparam NPL_FE_ST_DC_Q_LSB = 80;
localparam NPL_FE_ST_NOTCH_FREQ_LSB = 96;
localparam NPL_FE_ST_NOTCH_MAG_LSB = 120;
