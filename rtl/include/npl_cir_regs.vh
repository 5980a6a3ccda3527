// config word 0: search statistic
localparam NPL_CIR_LEAK_LSB = 0;
localparam NPL_CIR_LEAK_W = 4;
localparam NPL_CIR_SEG_SHIFT_LSB = 8;
localparam NPL_CIR_SEG_SHIFT_W = 4;
localparam NPL_CIR_PROD_SHIFT_LSB = 16;
localparam NPL_CIR_PROD_SHIFT_W = 5;

localparam [NPL_CFG_BITS-1:0] NPL_CIR_CFG_RESET = {
  224'd0,
  11'd0,
  5'd12,
  4'd0,
  4'd2,
  4'd0,
  4'd3
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_CIR_CFG_MASK = {
  224'd0,
  32'h001F_0F0F
};

// status word 0: accumulation progress
localparam NPL_CIR_ST_PRE_SYMS_LSB = 0;
localparam NPL_CIR_ST_STS_SYMS_LSB = 8;
localparam NPL_CIR_ST_SYMS_W = 8;
localparam NPL_CIR_ST_EXP_PRE_LSB = 16;
localparam NPL_CIR_ST_EXP_STS_LSB = 20;

// status word 1: saturation counts
localparam NPL_CIR_ST_ACC_SAT_LSB = 32;
localparam NPL_CIR_ST_D_SAT_LSB = 48;
localparam NPL_CIR_ST_SAT_W = 16;
