module npl_hif #(
    parameter SESSIONS  = 8,
    parameter CIR_TAPS  = 1016,
    parameter ADC_WIDTH = 6
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    psel,
    input  wire                    penable,
    input  wire                    pwrite,
    input  wire [            15:0] paddr,
    input  wire [            31:0] pwdata,
    output wire [            31:0] prdata,
    output wire                    pready,
    output wire                    pslverr,
    output wire                    irq,
    input  wire [            39:0] sfd_systime,
    input  wire [           127:0] fe_stat,
    input  wire [           127:0] trk_stat,
    input  wire [           127:0] acq_stat,
    input  wire [           127:0] cir_stat,
    input  wire [           127:0] sfd_stat,
    input  wire [           127:0] fp_stat,
    input  wire [           127:0] sts_stat,
    input  wire [           127:0] pay_stat,
    input  wire [           127:0] tx_stat,
    input  wire [           127:0] rrc_stat,
    input  wire [           127:0] key_stat,
    input  wire                    fe_clip_evt,
    input  wire                    rrc_evt_tx_done,
    input  wire                    rrc_evt_rx_done,
    input  wire                    key_evt_done,
    input  wire                    key_evt_err,
    input  wire                    key_zeroizing,
    input  wire                    rrc_busy,
    input  wire                    rrc_sess_run,
    input  wire [    SESSIONS-1:0] rrc_sess_active,
    input  wire                    rrc_fifo_rsv,
    input  wire [             7:0] rrc_fifo_rsv_words,
    input  wire                    rrc_fifo_rel,
    input  wire [             7:0] rrc_fifo_rel_words,
    input  wire                    rrc_rec_push,
    input  wire [            31:0] rrc_rec_data,
    input  wire                    rrc_overrun,
    input  wire [             4:0] pay_txbuf_addr,
    input  wire [             1:0] cir_busy,
    input  wire                    cir_hif_rvld,
    input  wire [            31:0] cir_hif_rdata,
    input  wire [             3:0] cir_exp_pre,
    input  wire [             3:0] cir_exp_sts,
    output wire                    hif_srst,
    output wire [             7:0] hif_cmd,
    output wire [           255:0] hif_cfg_fe,
    output wire [           255:0] hif_cfg_trk,
    output wire [           255:0] hif_cfg_acq,
    output wire [           255:0] hif_cfg_cir,
    output wire [           255:0] hif_cfg_sfd,
    output wire [           255:0] hif_cfg_fp,
    output wire [           255:0] hif_cfg_sts,
    output wire [           255:0] hif_cfg_pay,
    output wire [           255:0] hif_cfg_tx,
    output wire [           255:0] hif_cfg_rrc,
    output wire [           255:0] hif_cfg_key,
    output wire [           255:0] hif_cfg_frm,
    output wire [SESSIONS*256-1:0] hif_sess_cfg,
    output wire [           253:0] hif_code_tbl,
    output wire [            31:0] hif_sfd_tbl,
    output wire [           895:0] hif_sts_map,
    output wire [            31:0] hif_txbuf_rdata,
    output wire                    hif_key_wr,
    output wire [             1:0] hif_key_widx,
    output wire [            31:0] hif_key_wdata,
    output wire                    hif_cir_rd,
    output wire                    hif_cir_bank,
    output wire [             9:0] hif_cir_tap,
    output wire [            10:0] hif_fifo_free
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_hif_map.vh"
  `include "npl_key_regs.vh"
  `include "npl_trk_regs.vh"
  `include "npl_sfd_regs.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACCESS = 2'd1;
  localparam [1:0] ST_CIR = 2'd2;

  localparam [3:0] CIR_WAIT_LAST = NPL_HIF_CIR_WAIT_MAX;

  // setup-cycle decode
  wire [3:0] dec_region;
  wire [3:0] dec_unit;
  wire [4:0] dec_word;
  wire [2:0] dec_sess;
  wire dec_bank;
  wire [9:0] dec_tap;

  npl_hif_decode #(
      .SESSIONS(SESSIONS),
      .CIR_TAPS(CIR_TAPS)
  ) u_decode (
      .addr  (paddr[15:2]),
      .region(dec_region),
      .unit  (dec_unit),
      .word  (dec_word),
      .sess  (dec_sess),
      .bank  (dec_bank),
      .tap   (dec_tap)
  );

  reg [1:0] state;
  wire setup = state == ST_IDLE && psel;

  // access rules, fixed by address and direction
  wire dec_datapath_unit = dec_unit <= NPL_UNIT_TX[3:0];
  wire dec_global_ro = dec_word != NPL_REG_CTRL[6:2] && dec_word != NPL_REG_STATUS[6:2]
                    && dec_word != NPL_REG_IRQ_STATUS[6:2] && dec_word != NPL_REG_IRQ_MASK[6:2]
                    && dec_word != NPL_REG_OVERRUN[6:2];
  wire dec_read_only = (dec_region == NPL_HIF_R_GLOBAL && dec_global_ro)
                    || dec_region == NPL_HIF_R_USTAT || dec_region == NPL_HIF_R_CIR;
  wire dec_fifo = dec_region == NPL_HIF_R_GLOBAL && dec_word == NPL_REG_FIFO_DATA[6:2];
  wire dec_cir_ok = !pwrite && !hif_srst && !cir_busy[dec_bank];

  // values the tracker cannot work with, refused whatever the lock
  wire dec_ucfg_word0 = dec_region == NPL_HIF_R_UCFG && dec_word[2:0] == 3'd0;
  wire [NPL_SFD_ZK_WIN_W-1:0] dec_zk_win = pwdata[NPL_SFD_ZK_WIN_LSB+:NPL_SFD_ZK_WIN_W];
  wire dec_bad_value = pwrite && dec_ucfg_word0
                    && ((dec_unit == NPL_UNIT_TRK[3:0] && pwdata[NPL_TRK_FINE_D8])
                        || (dec_unit == NPL_UNIT_SFD[3:0] && (dec_zk_win < 3'd2 || dec_zk_win > 3'd4)));

  wire dec_error = dec_region == NPL_HIF_R_NONE || (pwrite && dec_read_only)
                || (dec_region == NPL_HIF_R_CIR && !dec_cir_ok) || dec_bad_value;

  // rules that depend on the state in the access cycle
  wire dec_guard_srst = dec_region == NPL_HIF_R_CIR || dec_region == NPL_HIF_R_TXBUF
                     || ((dec_region == NPL_HIF_R_UCFG || dec_region == NPL_HIF_R_USTAT)
                         && dec_datapath_unit);
  wire dec_guard_busy = pwrite && dec_region == NPL_HIF_R_TXBUF;
  wire dec_locked_ucfg = dec_unit == NPL_UNIT_FRM[3:0]
                      || (dec_unit == NPL_UNIT_TRK[3:0] && dec_word[2:1] == 2'b00)
                      || (dec_unit == NPL_UNIT_SFD[3:0] && dec_word[2:0] == 3'd0);
  wire dec_guard_lock = pwrite && (dec_region == NPL_HIF_R_CODE || dec_region == NPL_HIF_R_SFD
                     || dec_region == NPL_HIF_R_STS_MAP
                     || (dec_region == NPL_HIF_R_UCFG && dec_locked_ucfg));
  wire dec_guard_sess = pwrite && dec_region == NPL_HIF_R_SESS;
  wire dec_guard_key = pwrite && dec_region == NPL_HIF_R_KEY;

  // transfer registers
  reg write_q;
  reg [3:0] region_q;
  reg [3:0] unit_q;
  reg [4:0] word_q;
  reg [2:0] sess_q;
  reg error_q;
  reg fifo_q;
  reg guard_srst_q;
  reg guard_busy_q;
  reg guard_lock_q;
  reg guard_sess_q;
  reg guard_key_q;
  reg [31:0] rdata_q;
  reg cir_rd_q;
  reg cir_bank_q;
  reg [9:0] cir_tap_q;
  reg [3:0] cir_wait;

  wire [31:0] reg_rdata;
  wire fifo_head_ok;
  wire [31:0] fifo_head_data;

  wire [7:0] sess_active;

  generate
    if (SESSIONS < 8) begin : g_sess_pad
      assign sess_active = {{(8 - SESSIONS) {1'b0}}, rrc_sess_active};
    end else begin : g_sess_full
      assign sess_active = rrc_sess_active;
    end
  endgenerate

  wire access = psel && penable;
  wire cir_timeout = cir_wait == CIR_WAIT_LAST;

  wire in_access = state == ST_ACCESS && access;
  wire in_cir = state == ST_CIR && access;
  wire cir_end = in_cir && (cir_hif_rvld || cir_timeout);

  wire cfg_lock = rrc_busy || rrc_sess_run;
  wire guard_error = (guard_srst_q && hif_srst) || (guard_busy_q && rrc_busy)
                  || (guard_lock_q && cfg_lock)
                  || (guard_sess_q && sess_active[sess_q])
                  || (guard_key_q && key_stat[NPL_KEY_ST_BUSY])
                  || (fifo_q && !fifo_head_ok);
  wire access_error = error_q || guard_error;

  // commits
  wire wr_commit = in_access && write_q && !access_error;
  wire rd_commit = in_access && !write_q && !access_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      write_q <= 1'b0;
      region_q <= NPL_HIF_R_NONE;
      unit_q <= 4'd0;
      word_q <= 5'd0;
      sess_q <= 3'd0;
      error_q <= 1'b0;
      fifo_q <= 1'b0;
      guard_srst_q <= 1'b0;
      guard_busy_q <= 1'b0;
      guard_lock_q <= 1'b0;
      guard_sess_q <= 1'b0;
      guard_key_q <= 1'b0;
      rdata_q <= 32'd0;
      cir_rd_q <= 1'b0;
      cir_bank_q <= 1'b0;
      cir_tap_q <= 10'd0;
      cir_wait <= 4'd0;
    end else begin
      cir_rd_q <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (psel) begin
            write_q <= pwrite;
            region_q <= dec_region;
            unit_q <= dec_unit;
            word_q <= dec_word;
            sess_q <= dec_sess;
            error_q <= dec_error;
            fifo_q <= dec_fifo && !pwrite;
            guard_srst_q <= dec_guard_srst;
            guard_busy_q <= dec_guard_busy;
            guard_lock_q <= dec_guard_lock;
            guard_sess_q <= dec_guard_sess;
            guard_key_q <= dec_guard_key;
            rdata_q <= pwrite ? 32'd0 : reg_rdata;
            cir_bank_q <= dec_bank;
            cir_tap_q <= dec_tap;
            cir_wait <= 4'd0;
            if (dec_region == NPL_HIF_R_CIR && !dec_error) begin
              cir_rd_q <= 1'b1;
              state <= ST_CIR;
            end else begin
              state <= ST_ACCESS;
            end
          end
        end

        ST_ACCESS: begin
          if (!psel || penable) state <= ST_IDLE;
        end

        default: begin
          if (cir_end || !psel) state <= ST_IDLE;
          else if (access) cir_wait <= cir_wait + 1'b1;
        end
      endcase
    end
  end

  // response
  wire cir_error = cir_timeout && !cir_hif_rvld;
  wire [31:0] read_word = fifo_q ? fifo_head_data : rdata_q;

  assign pready = in_access || cir_end;
  assign pslverr = (in_access && access_error) || (cir_end && cir_error);
  assign prdata = (in_access && !write_q && !access_error) ? read_word
                : (cir_end && !cir_error) ? cir_hif_rdata : 32'd0;

  assign hif_cir_rd = cir_rd_q;
  assign hif_cir_bank = cir_bank_q;
  assign hif_cir_tap = cir_tap_q;

  // result fifo
  wire [9:0] fifo_used;
  wire [9:0] fifo_free;
  wire fifo_empty;
  wire fifo_record;

  npl_hif_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rrc_rec_push),
      .push_data  (rrc_rec_data),
      .rsv        (rrc_fifo_rsv),
      .rsv_words  (rrc_fifo_rsv_words),
      .rel        (rrc_fifo_rel),
      .rel_words  (rrc_fifo_rel_words),
      .head_req   (setup && dec_fifo && !pwrite),
      .pop        (rd_commit && fifo_q),
      .head_ok    (fifo_head_ok),
      .head_data  (fifo_head_data),
      .used       (fifo_used),
      .free       (fifo_free),
      .empty      (fifo_empty),
      .record_done(fifo_record)
  );

  assign hif_fifo_free = {1'b0, fifo_free};

  // registers
  wire [12*256-1:0] cfg;
  wire [12*128-1:0] unit_stat = {
    128'd0,
    key_stat,
    rrc_stat,
    tx_stat,
    pay_stat,
    sts_stat,
    fp_stat,
    sfd_stat,
    cir_stat,
    acq_stat,
    trk_stat,
    fe_stat
  };

  npl_hif_regs #(
      .SESSIONS (SESSIONS),
      .CIR_TAPS (CIR_TAPS),
      .ADC_WIDTH(ADC_WIDTH)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_setup       (setup && !pwrite),
      .rd_region      (dec_region),
      .rd_unit        (dec_unit),
      .rd_word        (dec_word),
      .rd_sess        (dec_sess),
      .rd_data        (reg_rdata),
      .wr_en          (wr_commit),
      .rd_done        (rd_commit),
      .acc_region     (region_q),
      .acc_unit       (unit_q),
      .acc_word       (word_q),
      .acc_sess       (sess_q),
      .wr_data        (pwdata),
      .sfd_systime    (sfd_systime),
      .unit_stat      (unit_stat),
      .cir_exp_pre    (cir_exp_pre),
      .cir_exp_sts    (cir_exp_sts),
      .rrc_busy       (rrc_busy),
      .cfg_lock       (cfg_lock),
      .key_zeroizing  (key_zeroizing),
      .fe_clip_evt    (fe_clip_evt),
      .rrc_evt_tx_done(rrc_evt_tx_done),
      .rrc_evt_rx_done(rrc_evt_rx_done),
      .key_evt_done   (key_evt_done),
      .key_evt_err    (key_evt_err),
      .rrc_overrun    (rrc_overrun),
      .fifo_record    (fifo_record),
      .fifo_empty     (fifo_empty),
      .fifo_used      (fifo_used),
      .fifo_free      (fifo_free),
      .pay_txbuf_addr (pay_txbuf_addr),
      .hif_srst       (hif_srst),
      .hif_cmd        (hif_cmd),
      .cfg            (cfg),
      .sess_cfg       (hif_sess_cfg),
      .code_tbl       (hif_code_tbl),
      .sfd_tbl        (hif_sfd_tbl),
      .sts_map        (hif_sts_map),
      .txbuf_rdata    (hif_txbuf_rdata),
      .key_wr         (hif_key_wr),
      .key_widx       (hif_key_widx),
      .key_wdata      (hif_key_wdata),
      .irq            (irq)
  );

  assign hif_cfg_fe  = cfg[NPL_UNIT_FE*256+:256];
  assign hif_cfg_trk = cfg[NPL_UNIT_TRK*256+:256];
  assign hif_cfg_acq = cfg[NPL_UNIT_ACQ*256+:256];
  assign hif_cfg_cir = cfg[NPL_UNIT_CIR*256+:256];
  assign hif_cfg_sfd = cfg[NPL_UNIT_SFD*256+:256];
  assign hif_cfg_fp  = cfg[NPL_UNIT_FP*256+:256];
  assign hif_cfg_sts = cfg[NPL_UNIT_STS*256+:256];
  assign hif_cfg_pay = cfg[NPL_UNIT_PAY*256+:256];
  assign hif_cfg_tx  = cfg[NPL_UNIT_TX*256+:256];
  assign hif_cfg_rrc = cfg[NPL_UNIT_RRC*256+:256];
  assign hif_cfg_key = cfg[NPL_UNIT_KEY*256+:256];
  assign hif_cfg_frm = cfg[NPL_UNIT_FRM*256+:256];

endmodule
