module npl_pay (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             srst,
    // the config block is read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    255:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             rrc_abort,
    input  wire             tx_pay_start,
    input  wire             tx_pay_rd,
    input  wire [     31:0] hif_txbuf_rdata,
    input  wire             rrc_msg_sel,
    input  wire [      6:0] rrc_msg_len,
    input  wire [     31:0] rrc_msg_rdata,
    input  wire [      2:0] sfd_phase,
    input  wire             sfd_data_sym,
    input  wire             sfd_commit_vld,
    input  wire             sfd_commit,
    input  wire             trk_slip,
    input  wire             trk_slip_dir,
    input  wire [     41:0] trk_drift_rate,
    input  wire             acq_mf_vld,
    input  wire [ 8*18-1:0] acq_mf_i,
    input  wire [ 8*18-1:0] acq_mf_q,
    input  wire [      9:0] acq_mf_tap,
    input  wire             fp_rake_vld,
    input  wire [      4:0] fp_rake_n,
    input  wire [16*10-1:0] fp_rake_tap,
    input  wire [ 16*8-1:0] fp_rake_wi,
    input  wire [ 16*8-1:0] fp_rake_wq,
    input  wire [      4:0] rrc_pay_raddr,
    output wire [      4:0] pay_txbuf_addr,
    output wire             pay_tx_rdy,
    output wire             pay_tx_bit,
    output wire             pay_tx_last,
    output wire             pay_rx_phr_vld,
    output wire [     15:0] pay_rx_phr,
    output wire             pay_rx_phr_ok,
    output wire             pay_rx_done,
    output wire             pay_rx_crc_ok,
    output wire [      6:0] pay_rx_len,
    output wire [     31:0] pay_rx_rdata,
    output wire [    127:0] pay_stat
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_pay_regs.vh"

  localparam COUNT_W = NPL_PAY_ST_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  wire               clear;
  wire               data_mode;
  wire               sts_mode;
  wire               sts_taken;
  reg                data_mode_q;
  reg                sts_start_q;
  wire               tx_busy;
  wire               rx_busy;
  wire               soft_vld;
  wire [        3:0] soft_value;
  reg                phr_ok_q;
  reg                crc_ok_q;
  reg  [COUNT_W-1:0] frames_q;
  reg  [COUNT_W-1:0] crc_err_q;
  reg  [COUNT_W-1:0] phr_err_q;

  assign clear = srst || rrc_abort;
  assign data_mode = (sfd_phase == NPL_PH_DATA);
  assign sts_mode = (sfd_phase == NPL_PH_STS) || (sfd_phase == NPL_PH_GAP);

  npl_pay_enc u_enc (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (tx_pay_start),
      .length     (rrc_msg_sel ? rrc_msg_len : cfg[NPL_PAY_CFG_TXLEN_LSB+:NPL_PAY_CFG_TXLEN_W]),
      .pop        (tx_pay_rd),
      .txbuf_rdata(rrc_msg_sel ? rrc_msg_rdata : hif_txbuf_rdata),
      .txbuf_addr (pay_txbuf_addr),
      .rdy        (pay_tx_rdy),
      .coded_bit  (pay_tx_bit),
      .last       (pay_tx_last),
      .busy       (tx_busy)
  );

  // Lag 0 of a data symbol is on lane 4 when the STS started on lane 4 (P/4 odd). Such words are
  // joined from two cycles so that lag 0 is on lane 0 again, which costs one cycle on every word.
  localparam MF_W = 18;
  localparam HALF_W = 4 * MF_W;
  wire               lane4 = acq_mf_tap[2];
  reg  [ HALF_W-1:0] hold_i;
  reg  [ HALF_W-1:0] hold_q;
  reg                hold_sym;
  reg                mf_vld_s1;
  reg                data_sym_s1;
  reg  [        9:0] mf_tap_s1;
  reg  [ 8*MF_W-1:0] mf_i_s1;
  reg  [ 8*MF_W-1:0] mf_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_sym    <= 1'b0;
      mf_vld_s1   <= 1'b0;
      data_sym_s1 <= 1'b0;
    end else begin
      if (acq_mf_vld) hold_sym <= sfd_data_sym;
      mf_vld_s1   <= acq_mf_vld;
      data_sym_s1 <= lane4 ? hold_sym : sfd_data_sym;
    end
  end

  always @(posedge clk) begin
    if (acq_mf_vld) begin
      hold_i <= acq_mf_i[8*MF_W-1-:HALF_W];
      hold_q <= acq_mf_q[8*MF_W-1-:HALF_W];
    end
    mf_tap_s1 <= lane4 ? acq_mf_tap - 10'd4 : acq_mf_tap;
    mf_i_s1   <= lane4 ? {acq_mf_i[HALF_W-1:0], hold_i} : acq_mf_i;
    mf_q_s1   <= lane4 ? {acq_mf_q[HALF_W-1:0], hold_q} : acq_mf_q;
  end

  // position of the data against the preamble cir
  wire [6:0] rake_offset;
  wire [5:0] rake_fraction;

  npl_pay_pos u_pos (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .phase     (sfd_phase),
      .track     (cfg[NPL_PAY_CFG_TRACK]),
      .commit_vld(sfd_commit_vld),
      .commit    (sfd_commit),
      .slip      (trk_slip),
      .slip_dir  (trk_slip_dir),
      .drift_rate(trk_drift_rate),
      .offset    (rake_offset),
      .fraction  (rake_fraction)
  );

  // the preamble run gives one set of fingers a frame, which may come in the DATA phase
  npl_pay_rake u_rake (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .data_mode (data_mode),
      .sts_mode  (sts_mode),
      .data_sym  (data_sym_s1),
      .mf_vld    (mf_vld_s1),
      .mf_i      (mf_i_s1),
      .mf_q      (mf_q_s1),
      .mf_tap    (mf_tap_s1),
      .rake_load (fp_rake_vld),
      .rake_n    (fp_rake_n),
      .rake_tap  (fp_rake_tap),
      .rake_wi   (fp_rake_wi),
      .rake_wq   (fp_rake_wq),
      .shift     (cfg[NPL_PAY_CFG_SHIFT_LSB+:NPL_PAY_CFG_SHIFT_W]),
      .offset    (rake_offset),
      .fraction  (rake_fraction),
      .loop_kp   (cfg[NPL_PAY_CFG_KP_LSB+:NPL_PAY_CFG_KP_W]),
      .loop_ki   (cfg[NPL_PAY_CFG_KI_LSB+:NPL_PAY_CFG_KI_W]),
      .soft_vld  (soft_vld),
      .soft_value(soft_value),
      .sts_taken (sts_taken)
  );

  npl_pay_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .data_mode (data_mode),
      .soft_vld  (soft_vld),
      .soft_value(soft_value),
      .rd_addr   (rrc_pay_raddr),
      .rd_data   (pay_rx_rdata),
      .phr_vld   (pay_rx_phr_vld),
      .phr       (pay_rx_phr),
      .phr_ok    (pay_rx_phr_ok),
      .done      (pay_rx_done),
      .crc_ok    (pay_rx_crc_ok),
      .length    (pay_rx_len),
      .busy      (rx_busy)
  );

  // outcome of the last frame and saturating counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_mode_q <= 1'b0;
      sts_start_q <= 1'b0;
    end else begin
      data_mode_q <= data_mode;
      if (data_mode && !data_mode_q)
        sts_start_q <= sts_taken && !clear && (cfg[NPL_PAY_CFG_KP_LSB+:NPL_PAY_CFG_KP_W] != 8'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phr_ok_q  <= 1'b0;
      crc_ok_q  <= 1'b0;
      frames_q  <= {COUNT_W{1'b0}};
      crc_err_q <= {COUNT_W{1'b0}};
      phr_err_q <= {COUNT_W{1'b0}};
    end else begin
      if (pay_rx_phr_vld) begin
        phr_ok_q <= pay_rx_phr_ok;
        crc_ok_q <= 1'b0;
        if (!pay_rx_phr_ok && (phr_err_q != COUNT_MAX)) phr_err_q <= phr_err_q + 1'b1;
      end
      if (pay_rx_done && pay_rx_phr_ok) begin
        crc_ok_q <= pay_rx_crc_ok;
        if (frames_q != COUNT_MAX) frames_q <= frames_q + 1'b1;
        if (!pay_rx_crc_ok && (crc_err_q != COUNT_MAX)) crc_err_q <= crc_err_q + 1'b1;
      end
    end
  end

  assign pay_stat[NPL_PAY_ST_TX_BUSY] = tx_busy;
  assign pay_stat[NPL_PAY_ST_RX_BUSY] = rx_busy;
  assign pay_stat[NPL_PAY_ST_PHR_OK] = phr_ok_q;
  assign pay_stat[NPL_PAY_ST_CRC_OK] = crc_ok_q;
  assign pay_stat[NPL_PAY_ST_STS_START] = sts_start_q;
  assign pay_stat[NPL_PAY_ST_RX_LEN_LSB-1:NPL_PAY_ST_STS_START+1] = 3'd0;
  assign pay_stat[NPL_PAY_ST_RX_LEN_LSB+:7] = pay_rx_len;
  assign pay_stat[NPL_PAY_ST_PHR_LSB-1] = 1'b0;
  assign pay_stat[NPL_PAY_ST_PHR_LSB+:16] = pay_rx_phr;
  assign pay_stat[NPL_PAY_ST_FRAMES_LSB+:COUNT_W] = frames_q;
  assign pay_stat[NPL_PAY_ST_CRC_ERR_LSB+:COUNT_W] = crc_err_q;
  assign pay_stat[NPL_PAY_ST_PHR_ERR_LSB+:COUNT_W] = phr_err_q;
  assign pay_stat[127:NPL_PAY_ST_PHR_ERR_LSB+COUNT_W] = 48'd0;

endmodule
