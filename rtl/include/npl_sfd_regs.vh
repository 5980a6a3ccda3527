// config word 0: peak window and accumulation start
localparam NPL_SFD_ZK_WIN_LSB = 16;
localparam NPL_SFD_ZK_WIN_W = 3;
localparam NPL_SFD_ACC_SKIP_LSB = 24;
localparam NPL_SFD_ACC_SKIP_W = 4;

// config word 1: classification and pattern match
localparam NPL_SFD_TIMEOUT_LSB = 32;
localparam NPL_SFD_TIMEOUT_W = 8;
localparam NPL_SFD_ZERO_SHIFT_LSB = 40;
localparam NPL_SFD_ZERO_SHIFT_W = 4;
localparam NPL_SFD_MAX_ERR_LSB = 44;
localparam NPL_SFD_MAX_ERR_W = 2;
localparam NPL_SFD_SOFT_K_LSB = 48;
localparam NPL_SFD_SOFT_K_W = 4;

// config word 2: receive datapath latency in ticks
localparam NPL_SFD_RX_LAT_LSB = 64;
localparam NPL_SFD_RX_LAT_W = 20;

// config word 3: receive antenna delay in ticks
localparam NPL_SFD_ANT_DELAY_LSB = 96;
localparam NPL_SFD_ANT_DELAY_W = 16;

localparam [NPL_CFG_BITS-1:0] NPL_SFD_CFG_RESET = {
  128'd0,
  32'd0,
  32'd16384,
  12'd0,
  4'd12,
  2'd0,
  2'd0,
  4'd2,
  8'd128,
  4'd0,
  4'd2,
  5'd0,
  3'd2,
  16'd0
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_SFD_CFG_MASK = {
  128'd0,
  32'h0000_FFFF,
  32'h000F_FFFF,
  32'h000F_3FFF,
  32'h0F07_0000
};

// status word 0: receive state
localparam NPL_SFD_ST_PHASE_LSB = 0;
localparam NPL_SFD_ST_STATUS_LSB = 4;
localparam NPL_SFD_ST_COMMITS_LSB = 8;
localparam NPL_SFD_ST_SLIPS_LSB = 16;
localparam NPL_SFD_ST_SYMS_LSB = 24;

// status words 1 and 2: last receive timestamp
localparam NPL_SFD_ST_TS_LO_LSB = 32;
localparam NPL_SFD_ST_TS_HI_LSB = 64;

// status word 3: class counts of the last receive
localparam NPL_SFD_ST_POS_LSB = 96;
localparam NPL_SFD_ST_NEG_LSB = 104;
localparam NPL_SFD_ST_ZERO_LSB = 112;

// longest wait of the end of reception for the timestamp, in cycles
localparam NPL_SFD_END_WAIT_W = 11;
localparam [NPL_SFD_END_WAIT_W-1:0] NPL_SFD_END_WAIT = 11'd1024;
