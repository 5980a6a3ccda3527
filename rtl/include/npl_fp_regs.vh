// config word 0: noise window, leading-edge window and STS presence factor
localparam NPL_FP_NOISE_START_LSB = 0;
localparam NPL_FP_NOISE_START_W = 10;
localparam NPL_FP_NOISE_LOG2_LSB = 12;
localparam NPL_FP_NOISE_LOG2_W = 4;
localparam NPL_FP_WIN_LSB = 16;
localparam NPL_FP_WIN_W = 8;
localparam NPL_FP_PRESENT_LSB = 24;
localparam NPL_FP_PRESENT_W = 8;

// config word 1: threshold factors, preamble bank then STS bank
localparam NPL_FP_NF_LSB = 32;
localparam NPL_FP_NF_W = 8;
localparam NPL_FP_PF_LSB = 40;
localparam NPL_FP_PF_W = 8;
localparam NPL_FP_NF_STS_LSB = 48;
localparam NPL_FP_NF_STS_W = 8;
localparam NPL_FP_PF_STS_LSB = 56;
localparam NPL_FP_PF_STS_W = 8;

// config word 2: multipath and nlos indicators, joint threshold
localparam NPL_FP_MP_FRAC_LSB = 64;
localparam NPL_FP_MP_FRAC_W = 8;
localparam NPL_FP_MP_WIN_LSB = 72;
localparam NPL_FP_MP_WIN_W = 5;
localparam NPL_FP_NLOS_DB_LSB = 80;
localparam NPL_FP_NLOS_DB_W = 5;
localparam NPL_FP_NF_JOINT_LSB = 88;
localparam NPL_FP_NF_JOINT_W = 8;

// config word 3: rake fingers, fallback of the joint search
localparam NPL_FP_RAKE_N_LSB = 96;
localparam NPL_FP_RAKE_N_W = 5;
localparam NPL_FP_RAKE_WIN_LSB = 104;
localparam NPL_FP_RAKE_WIN_W = 6;
localparam NPL_FP_FALLBACK_LSB = 112;
localparam NPL_FP_FALLBACK_W = 5;

localparam [NPL_CFG_BITS-1:0] NPL_FP_CFG_RESET = {
  128'd0,
  32'h00032008,
  32'hd0061f40,
  32'h0d600d80,
  32'hf0208100
};

// field bits, the rest read as zero
localparam [NPL_CFG_BITS-1:0] NPL_FP_CFG_MASK = {
  128'd0,
  32'h001F_3F1F,
  32'hFF1F_1FFF,
  32'hFFFF_FFFF,
  32'hFFFF_F3FF
};

// status word 0: first path of the last run
localparam NPL_FP_ST_TAP_LSB = 0;
localparam NPL_FP_ST_FRAC_LSB = 10;
localparam NPL_FP_ST_BANK_LSB = 17;
localparam NPL_FP_ST_MPATH_LSB = 18;
localparam NPL_FP_ST_NLOS_LSB = 19;
localparam NPL_FP_ST_RAKE_N_LSB = 20;
localparam NPL_FP_ST_PEAK_LSB = 32;
localparam NPL_FP_ST_STS_TAP_LSB = 42;
localparam NPL_FP_ST_SHIFT_LSB = 52;
localparam NPL_FP_ST_JOINT_LSB = 54;
localparam NPL_FP_ST_PRESENT_LSB = 55;
localparam NPL_FP_ST_WEAK_LSB = 56;

// status word 2: run length in cycles and run count
localparam NPL_FP_ST_CYCLES_LSB = 64;
localparam NPL_FP_ST_RUNS_LSB = 80;
