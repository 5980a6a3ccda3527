module npl_hif_regs #(
    parameter SESSIONS  = 8,
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rd_setup,
    input  wire [             3:0] rd_region,
    input  wire [             3:0] rd_unit,
    input  wire [             4:0] rd_word,
    input  wire [             2:0] rd_sess,
    output reg  [            31:0] rd_data,
    input  wire                    wr_en,
    input  wire                    rd_done,
    input  wire [             3:0] acc_region,
    input  wire [             3:0] acc_unit,
    input  wire [             4:0] acc_word,
    input  wire [             2:0] acc_sess,
    input  wire [            31:0] wr_data,
    input  wire [            39:0] sfd_systime,
    input  wire [      12*128-1:0] unit_stat,
    input  wire [             3:0] cir_exp_pre,
    input  wire [             3:0] cir_exp_sts,
    input  wire                    rrc_busy,
    input  wire                    cfg_lock,
    input  wire                    key_zeroizing,
    input  wire                    fe_clip_evt,
    input  wire                    rrc_evt_tx_done,
    input  wire                    rrc_evt_rx_done,
    input  wire                    key_evt_done,
    input  wire                    key_evt_err,
    input  wire                    rrc_overrun,
    input  wire                    fifo_record,
    input  wire                    fifo_empty,
    input  wire [             9:0] fifo_used,
    input  wire [             9:0] fifo_free,
    input  wire [             4:0] pay_txbuf_addr,
    output reg                     hif_srst,
    output reg  [             7:0] hif_cmd,
    output reg  [      12*256-1:0] cfg,
    output reg  [SESSIONS*256-1:0] sess_cfg,
    output wire [           253:0] code_tbl,
    output reg  [            31:0] sfd_tbl,
    output reg  [           895:0] sts_map,
    output wire [            31:0] txbuf_rdata,
    output reg                     key_wr,
    output reg  [             1:0] key_widx,
    output reg  [            31:0] key_wdata,
    output reg                     irq
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"
  `include "npl_hif_map.vh"
  `include "npl_hif_tables.vh"
  `include "npl_fe_regs.vh"
  `include "npl_trk_regs.vh"
  `include "npl_acq_regs.vh"
  `include "npl_cir_regs.vh"
  `include "npl_sfd_regs.vh"
  `include "npl_fp_regs.vh"
  `include "npl_sts_regs.vh"
  `include "npl_pay_regs.vh"
  `include "npl_tx_regs.vh"
  `include "npl_rrc_regs.vh"
  `include "npl_key_regs.vh"

  localparam CODE_BITS = NPL_CODE_MAX * NPL_TERN_W;
  localparam [3:0] SRST_LAST = NPL_HIF_SRST_LAST[3:0];
  localparam MAP_BITS = NPL_STS_MAP_N * NPL_STS_MAP_W;

  // global register word indexes
  localparam [4:0] W_ID = NPL_REG_ID[6:2];
  localparam [4:0] W_PARAM = NPL_REG_PARAM[6:2];
  localparam [4:0] W_CTRL = NPL_REG_CTRL[6:2];
  localparam [4:0] W_STATUS = NPL_REG_STATUS[6:2];
  localparam [4:0] W_IRQ_STATUS = NPL_REG_IRQ_STATUS[6:2];
  localparam [4:0] W_IRQ_MASK = NPL_REG_IRQ_MASK[6:2];
  localparam [4:0] W_TIME_LO = NPL_REG_TIME_LO[6:2];
  localparam [4:0] W_TIME_HI = NPL_REG_TIME_HI[6:2];
  localparam [4:0] W_FIFO_LEVEL = NPL_REG_FIFO_LEVEL[6:2];
  localparam [4:0] W_OVERRUN = NPL_REG_OVERRUN[6:2];
  localparam [4:0] W_CIR_EXP = NPL_REG_CIR_EXP[6:2];

  // reset values of the twelve config blocks, unit 0 lowest
  localparam [12*256-1:0] CFG_RESET = {
    NPL_FRM_CFG_RESET,
    NPL_KEY_CFG_RESET,
    NPL_RRC_CFG_RESET,
    NPL_TX_CFG_RESET,
    NPL_PAY_CFG_RESET,
    NPL_STS_CFG_RESET,
    NPL_FP_CFG_RESET,
    NPL_SFD_CFG_RESET,
    NPL_CIR_CFG_RESET,
    NPL_ACQ_CFG_RESET,
    NPL_TRK_CFG_RESET,
    NPL_FE_CFG_RESET
  };

  // field bits of the twelve config blocks, unit 0 lowest
  localparam [12*256-1:0] CFG_MASK = {
    NPL_FRM_CFG_MASK,
    NPL_KEY_CFG_MASK,
    NPL_RRC_CFG_MASK,
    NPL_TX_CFG_MASK,
    NPL_PAY_CFG_MASK,
    NPL_STS_CFG_MASK,
    NPL_FP_CFG_MASK,
    NPL_SFD_CFG_MASK,
    NPL_CIR_CFG_MASK,
    NPL_ACQ_CFG_MASK,
    NPL_TRK_CFG_MASK,
    NPL_FE_CFG_MASK
  };

  function [MAP_BITS-1:0] identity_map;
    input integer entries;
    integer n;
    begin
      identity_map = {MAP_BITS{1'b0}};
      for (n = 0; n < entries; n = n + 1) begin
        identity_map[n*NPL_STS_MAP_W+:NPL_STS_MAP_W] = n[NPL_STS_MAP_W-1:0];
      end
    end
  endfunction

  localparam [MAP_BITS-1:0] MAP_RESET = identity_map(NPL_STS_MAP_N);

  localparam [31:0] PARAM_VALUE =
      (SESSIONS << NPL_PARAM_SESSIONS_LSB)
      | (CIR_TAPS << NPL_PARAM_TAPS_LSB)
      | (ADC_WIDTH << NPL_PARAM_ADC_LSB);

  wire acc_global = acc_region == NPL_HIF_R_GLOBAL;
  wire wr_ctrl = wr_en && acc_global && acc_word == W_CTRL;
  wire wr_status = wr_en && acc_global && acc_word == W_STATUS;
  wire wr_irq_status = wr_en && acc_global && acc_word == W_IRQ_STATUS;
  wire wr_irq_mask = wr_en && acc_global && acc_word == W_IRQ_MASK;
  wire wr_overrun = wr_en && acc_global && acc_word == W_OVERRUN;

  // commands and soft reset
  reg [3:0] srst_count;
  wire srst_done = hif_srst && srst_count == 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_cmd <= {NPL_CMD_W{1'b0}};
      hif_srst <= 1'b0;
      srst_count <= 4'd0;
    end else begin
      hif_cmd <= wr_ctrl ? wr_data[NPL_CMD_W-1:0] : {NPL_CMD_W{1'b0}};
      if (wr_ctrl && wr_data[NPL_CMD_SRST]) begin
        hif_srst   <= 1'b1;
        srst_count <= SRST_LAST;
      end else if (srst_done) begin
        hif_srst <= 1'b0;
      end else if (hif_srst) begin
        srst_count <= srst_count - 1'b1;
      end
    end
  end

  // interrupts: events set, write 1 clears, an event wins over a clear
  reg  [NPL_IRQ_W-1:0] irq_status;
  reg  [NPL_IRQ_W-1:0] irq_mask;
  wire [NPL_IRQ_W-1:0] irq_events;

  assign irq_events[NPL_IRQ_RECORD] = fifo_record;
  assign irq_events[NPL_IRQ_OVERRUN] = rrc_overrun;
  assign irq_events[NPL_IRQ_TX_DONE] = rrc_evt_tx_done;
  assign irq_events[NPL_IRQ_RX_DONE] = rrc_evt_rx_done;
  assign irq_events[NPL_IRQ_KEY_DONE] = key_evt_done;
  assign irq_events[NPL_IRQ_KEY_ERR] = key_evt_err;
  assign irq_events[NPL_IRQ_CLIP] = fe_clip_evt;
  assign irq_events[NPL_IRQ_SRST_DONE] = srst_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {NPL_IRQ_W{1'b0}};
      irq_mask <= {NPL_IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~(wr_irq_status ? wr_data[NPL_IRQ_W-1:0] : {NPL_IRQ_W{1'b0}}))
                  | irq_events;
      if (wr_irq_mask) irq_mask <= wr_data[NPL_IRQ_W-1:0];
      irq <= |(irq_status & irq_mask);
    end
  end

  // overrun count and sticky status
  reg [31:0] overrun_count;
  reg overrun_sticky;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_count  <= 32'd0;
      overrun_sticky <= 1'b0;
    end else begin
      if (wr_overrun) overrun_count <= {31'd0, rrc_overrun};
      else if (rrc_overrun && overrun_count != 32'hFFFF_FFFF) overrun_count <= overrun_count + 1'b1;

      if (rrc_overrun) overrun_sticky <= 1'b1;
      else if (wr_status && wr_data[NPL_STATUS_OVERRUN]) overrun_sticky <= 1'b0;
    end
  end

  // time: a TIME_LO read latches the high byte it was read with
  reg [7:0] time_hi;
  reg [7:0] time_hi_snap;
  wire rd_time_lo = rd_setup && rd_region == NPL_HIF_R_GLOBAL && rd_word == W_TIME_LO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi <= 8'd0;
      time_hi_snap <= 8'd0;
    end else begin
      if (rd_time_lo) time_hi_snap <= sfd_systime[39:32];
      if (rd_done && acc_global && acc_word == W_TIME_LO) time_hi <= time_hi_snap;
    end
  end

  // unit config blocks
  genvar u;
  genvar w;
  generate
    for (u = 0; u < NPL_UNITS; u = u + 1) begin : g_unit
      for (w = 0; w < NPL_CFG_WORDS; w = w + 1) begin : g_word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg[(u*NPL_CFG_WORDS+w)*32+:32] <= CFG_RESET[(u*NPL_CFG_WORDS+w)*32+:32];
          end else if (wr_en && acc_region == NPL_HIF_R_UCFG && acc_unit == u
                       && acc_word[2:0] == w) begin
            cfg[(u*NPL_CFG_WORDS+w)*32+:32] <= wr_data & CFG_MASK[(u*NPL_CFG_WORDS+w)*32+:32];
          end
        end
      end
    end
  endgenerate

  // session table
  genvar s;
  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_sess
      for (w = 0; w < NPL_SESS_WORDS; w = w + 1) begin : g_word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            sess_cfg[(s*NPL_SESS_WORDS+w)*32+:32] <= 32'd0;
          end else if (wr_en && acc_region == NPL_HIF_R_SESS && acc_sess == s
                       && acc_word[2:0] == w) begin
            sess_cfg[(s*NPL_SESS_WORDS+w)*32+:32] <= wr_data;
          end
        end
      end
    end
  endgenerate

  // tables
  reg [CODE_BITS-1:0] code_q;
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q  <= NPL_CODE_DEFAULT;
      sfd_tbl <= NPL_SFD_DEFAULT;
      sts_map <= MAP_RESET;
    end else if (wr_en) begin
      for (b = 0; b < CODE_BITS; b = b + 1) begin
        if (acc_region == NPL_HIF_R_CODE && acc_word[2:0] == b[7:5]) code_q[b] <= wr_data[b[4:0]];
      end
      if (acc_region == NPL_HIF_R_SFD) sfd_tbl <= wr_data;
      for (b = 0; b < MAP_BITS; b = b + 1) begin
        if (acc_region == NPL_HIF_R_STS_MAP && acc_word == b[9:5]) sts_map[b] <= wr_data[b[4:0]];
      end
    end
  end

  assign code_tbl = code_q;

  // transmit buffer, read by the payload codec
  reg [NPL_TXBUF_WORDS*32-1:0] txbuf;

  generate
    for (w = 0; w < NPL_TXBUF_WORDS; w = w + 1) begin : g_txbuf
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txbuf[w*32+:32] <= 32'd0;
        end else if (wr_en && acc_region == NPL_HIF_R_TXBUF && acc_word == w) begin
          txbuf[w*32+:32] <= wr_data;
        end
      end
    end
  endgenerate

  assign txbuf_rdata = txbuf[{pay_txbuf_addr, 5'd0}+:32];

  // root key words go straight to the key unit and are not kept here
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wr <= 1'b0;
      key_widx <= 2'd0;
      key_wdata <= 32'd0;
    end else begin
      key_wr <= wr_en && acc_region == NPL_HIF_R_KEY;
      key_widx <= acc_word[1:0];
      key_wdata <= (wr_en && acc_region == NPL_HIF_R_KEY) ? wr_data : 32'd0;
    end
  end

  // read mux, padded to whole powers of two
  wire [16*256-1:0] cfg_pad = {{(4 * 256) {1'b0}}, cfg};
  wire [16*128-1:0] stat_pad = {{(4 * 128) {1'b0}}, unit_stat};
  wire [ 8*256-1:0] sess_pad;

  generate
    if (SESSIONS < 8) begin : g_sess_pad
      assign sess_pad = {{((8 - SESSIONS) * 256) {1'b0}}, sess_cfg};
    end else begin : g_sess_full
      assign sess_pad = sess_cfg;
    end
  endgenerate

  wire [ 255:0] code_pad = {2'b00, code_q};
  wire [1023:0] map_pad = {128'd0, sts_map};

  always @* begin
    rd_data = 32'd0;
    case (rd_region)
      NPL_HIF_R_GLOBAL: begin
        case (rd_word)
          W_ID: rd_data = NPL_ID_VALUE;
          W_PARAM: rd_data = PARAM_VALUE;
          W_STATUS: begin
            rd_data[NPL_STATUS_SRST] = hif_srst;
            rd_data[NPL_STATUS_BUSY] = rrc_busy;
            rd_data[NPL_STATUS_ZEROIZE] = key_zeroizing;
            rd_data[NPL_STATUS_OVERRUN] = overrun_sticky;
            rd_data[NPL_STATUS_EMPTY] = fifo_empty;
            rd_data[NPL_STATUS_LOCK] = cfg_lock;
          end
          W_IRQ_STATUS: rd_data[NPL_IRQ_W-1:0] = irq_status;
          W_IRQ_MASK: rd_data[NPL_IRQ_W-1:0] = irq_mask;
          W_TIME_LO: rd_data = sfd_systime[31:0];
          W_TIME_HI: rd_data[7:0] = time_hi;
          W_FIFO_LEVEL: begin
            rd_data[NPL_FIFO_USED_LSB+:NPL_FIFO_LEVEL_W] = fifo_used;
            rd_data[NPL_FIFO_FREE_LSB+:NPL_FIFO_LEVEL_W] = fifo_free;
          end
          W_OVERRUN: rd_data = overrun_count;
          W_CIR_EXP: rd_data[7:0] = {cir_exp_sts, cir_exp_pre};
          default: rd_data = 32'd0;
        endcase
      end
      NPL_HIF_R_UCFG: rd_data = cfg_pad[{rd_unit, rd_word[2:0], 5'd0}+:32];
      NPL_HIF_R_USTAT: rd_data = stat_pad[{rd_unit, rd_word[1:0], 5'd0}+:32];
      NPL_HIF_R_SESS: rd_data = sess_pad[{rd_sess, rd_word[2:0], 5'd0}+:32];
      NPL_HIF_R_TXBUF: rd_data = txbuf[{rd_word, 5'd0}+:32];
      NPL_HIF_R_CODE: rd_data = code_pad[{rd_word[2:0], 5'd0}+:32];
      NPL_HIF_R_SFD: rd_data = sfd_tbl;
      NPL_HIF_R_STS_MAP: rd_data = map_pad[{rd_word, 5'd0}+:32];
      default: rd_data = 32'd0;
    endcase
  end

endmodule
