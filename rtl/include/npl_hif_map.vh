// host interface address regions
localparam NPL_HIF_R_W = 4;
localparam [3:0] NPL_HIF_R_NONE = 4'd0;
localparam [3:0] NPL_HIF_R_GLOBAL = 4'd1;
localparam [3:0] NPL_HIF_R_UCFG = 4'd2;
localparam [3:0] NPL_HIF_R_USTAT = 4'd3;
localparam [3:0] NPL_HIF_R_SESS = 4'd4;
localparam [3:0] NPL_HIF_R_KEY = 4'd5;
localparam [3:0] NPL_HIF_R_TXBUF = 4'd6;
localparam [3:0] NPL_HIF_R_CODE = 4'd7;
localparam [3:0] NPL_HIF_R_SFD = 4'd8;
localparam [3:0] NPL_HIF_R_STS_MAP = 4'd9;
localparam [3:0] NPL_HIF_R_CIR = 4'd10;

// region sizes in words
localparam [5:0] NPL_HIF_GLOBAL_WORDS = 6'd12;
localparam [4:0] NPL_HIF_STS_MAP_WORDS = 5'd28;
localparam NPL_HIF_CODE_WORDS = 8;

// soft reset length and the longest cir read wait, in cycles
localparam NPL_HIF_SRST_CYCLES = 16;
localparam NPL_HIF_SRST_LAST = NPL_HIF_SRST_CYCLES - 1;
localparam NPL_HIF_CIR_WAIT_MAX = 8;
