// config word 0
localparam NPL_ACQ_WIN_LSB = 0;
localparam NPL_ACQ_WIN_W = 3;
localparam NPL_ACQ_QSHIFT_LSB = 4;
localparam NPL_ACQ_QSHIFT_W = 4;
localparam NPL_ACQ_NMIN_LSB = 8;
localparam NPL_ACQ_NMIN_W = 5;
localparam NPL_ACQ_DTHR_LSB = 16;
localparam NPL_ACQ_DTHR_W = 10;

// config word 1
localparam NPL_ACQ_CTHR_LSB = 32;
localparam NPL_ACQ_CTHR_W = 28;

// datapath widths
localparam NPL_ACQ_Q_W = 4;
localparam NPL_ACQ_QSUM_W = 16;
localparam NPL_ACQ_MAG_W = 28;
localparam NPL_ACQ_NF_W = 20;
localparam NPL_ACQ_EN_W = 36;

localparam [NPL_CFG_BITS-1:0] NPL_ACQ_CFG_RESET = {
  192'd0,
  32'd0,
  6'd0,
  10'd360,
  3'd0,
  5'd8,
  4'd10,
  1'b0,
  3'd2
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_ACQ_CFG_MASK = {
  192'd0,
  32'h0FFF_FFFF,
  32'h03FF_1FF7
};

// status word 0
localparam NPL_ACQ_ST_TAP_LSB = 0;
localparam NPL_ACQ_ST_BIN_LSB = 16;
localparam NPL_ACQ_ST_NSYM_LSB = 24;

// status word 3
localparam NPL_ACQ_ST_EVAL_LSB = 96;
localparam NPL_ACQ_ST_UNDERRUN_LSB = 127;

// history rows
localparam NPL_ACQ_ROWS = 256;
localparam NPL_ACQ_ROW_AW = 8;
localparam NPL_ACQ_ROW_W = 256;

// derotation of the stored search values, up to P = 508
localparam NPL_ACQ_SECT_W = 3;
localparam NPL_ACQ_QUADS = 127;
localparam NPL_ACQ_QUAD_W = 7;
