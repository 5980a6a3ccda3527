module npl_tx (
    clk,
    rst_n,
    srst,
    cfg,
    cfg_frm,
    hif_code_tbl,
    hif_sfd_tbl,
    sfd_systime,
    rrc_tx_arm,
    rrc_tx_immediate,
    rrc_tx_time,
    rrc_abort,
    sts_tx_rdy,
    sts_tx_pol,
    pay_tx_rdy,
    pay_tx_bit,
    pay_tx_last,
    tx_sts_rd,
    tx_pay_start,
    tx_pay_rd,
    tx_chip,
    tx_active,
    tx_busy,
    tx_done,
    tx_late,
    tx_ts,
    tx_status,
    tx_stat
);

  parameter STS_PULSES = 127;

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_tx_regs.vh"

  // cycles from the generator start to the first output cycle
  localparam [NPL_CYC_W-1:0] TX_LATENCY = 3;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CALC = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  localparam SLOT_W = 8;
  localparam SYMBOL_W = 9;
  localparam PRODUCT_W = SYMBOL_W + NPL_FRM_K_W;
  localparam SLOTS_W = PRODUCT_W + 3;
  localparam GEN_CYCLES_W = SLOTS_W;

  input wire clk;
  input wire rst_n;
  input wire srst;
  // register blocks are read in part, and times below one chip are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NPL_CFG_BITS-1:0] cfg;
  input wire [NPL_CFG_BITS-1:0] cfg_frm;
  input wire [NPL_CODE_MAX*NPL_TERN_W-1:0] hif_code_tbl;
  input wire [NPL_SFD_MAX*NPL_TERN_W-1:0] hif_sfd_tbl;
  input wire [NPL_TS_W-1:0] sfd_systime;
  input wire rrc_tx_arm;
  input wire rrc_tx_immediate;
  input wire [NPL_TS_W-1:0] rrc_tx_time;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rrc_abort;
  input wire sts_tx_rdy;
  input wire sts_tx_pol;
  input wire pay_tx_rdy;
  input wire pay_tx_bit;
  input wire pay_tx_last;
  output wire tx_sts_rd;
  output reg tx_pay_start;
  output wire tx_pay_rd;
  output wire [NPL_LANES*NPL_TERN_W-1:0] tx_chip;
  output wire tx_active;
  output wire tx_busy;
  output wire tx_done;
  output reg tx_late;
  output reg [NPL_TS_W-1:0] tx_ts;
  output wire [NPL_STAT_W-1:0] tx_status;
  output wire [NPL_STS_BITS-1:0] tx_stat;

  reg [1:0] state_q;
  reg [2:0] calc_step_q;
  reg immediate_q;
  reg [NPL_CYC_W-1:0] rmarker_cycle_q;
  reg [NPL_LANE_W-1:0] offset_q;
  reg [NPL_TX_ANT_DELAY_W-1:0] ant_delay_q;
  reg [NPL_TX_MARGIN_W-1:0] margin_q;
  reg [NPL_FRM_K_W-1:0] k_q;
  reg [1:0] code_shift_q;
  reg [NPL_FRM_NPRE_W-1:0] n_pre_q;
  reg [SYMBOL_W-1:0] n_prefix_q;
  reg [NPL_FRM_NSTS_W-1:0] n_sts_q;
  reg [PRODUCT_W-1:0] product_q;
  reg [SLOT_W-1:0] slot_last_q;
  reg [SYMBOL_W-1:0] prefix_last_q;
  reg lead_half_q;
  reg [GEN_CYCLES_W-1:0] gen_cycles_q;
  reg [NPL_CYC_W-1:0] start_cycle_q;
  reg late_q;
  reg st_late_q;
  reg st_sts_underrun_q;
  reg st_pay_underrun_q;
  reg st_arm_busy_q;
  reg st_aborted_q;

  wire clear = srst || rrc_abort;
  wire [NPL_CYC_W-1:0] now_cycle = sfd_systime[NPL_TS_W-1:NPL_TS_W-NPL_CYC_W];
  wire arm_accept = rrc_tx_arm && (state_q == ST_IDLE);

  wire [NPL_FRM_NPRE_W-1:0] cfg_n_pre = cfg_frm[NPL_FRM_NPRE_LSB+:NPL_FRM_NPRE_W];
  wire [NPL_FRM_NSFD_W-1:0] cfg_n_sfd = cfg_frm[NPL_FRM_NSFD_LSB+:NPL_FRM_NSFD_W];
  wire [1:0] cfg_log2_spacing = cfg_frm[NPL_FRM_LLOG2_LSB+:2];
  wire [NPL_TX_MARGIN_W-1:0] cfg_margin = cfg[NPL_TX_MARGIN_LSB+:NPL_TX_MARGIN_W];
  wire [NPL_TX_MARGIN_W-1:0] margin_eff =
      (cfg_margin < NPL_TX_MARGIN_MIN) ? NPL_TX_MARGIN_MIN : cfg_margin;

  wire [SLOTS_W-1:0] prefix_slots = {3'd0, product_q} << code_shift_q;
  wire [NPL_CYC_W-1:0] gen_cycles_wide = {{(NPL_CYC_W - GEN_CYCLES_W) {1'b0}}, gen_cycles_q};
  wire [NPL_CYC_W-1:0] start_lead = now_cycle - start_cycle_q;
  wire [NPL_CYC_W-1:0] start_ahead = start_cycle_q - now_cycle;
  wire gen_start = (state_q == ST_WAIT) && (start_lead == 0);
  wire gen_done = tx_done;

  wire sts_underrun;
  wire pay_underrun;
  wire [NPL_LANES*NPL_TERN_W-1:0] gen_chip;
  wire [NPL_LANES-1:0] gen_mask;
  wire gen_last;

  // arm, frame length and start cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      calc_step_q <= 3'd0;
      immediate_q <= 1'b0;
      rmarker_cycle_q <= {NPL_CYC_W{1'b0}};
      offset_q <= {NPL_LANE_W{1'b0}};
      ant_delay_q <= {NPL_TX_ANT_DELAY_W{1'b0}};
      margin_q <= {NPL_TX_MARGIN_W{1'b0}};
      k_q <= {NPL_FRM_K_W{1'b0}};
      code_shift_q <= 2'd0;
      n_pre_q <= {NPL_FRM_NPRE_W{1'b0}};
      n_prefix_q <= {SYMBOL_W{1'b0}};
      n_sts_q <= {NPL_FRM_NSTS_W{1'b0}};
      product_q <= {PRODUCT_W{1'b0}};
      slot_last_q <= {SLOT_W{1'b0}};
      prefix_last_q <= {SYMBOL_W{1'b0}};
      lead_half_q <= 1'b0;
      gen_cycles_q <= {GEN_CYCLES_W{1'b0}};
      start_cycle_q <= {NPL_CYC_W{1'b0}};
      late_q <= 1'b0;
      tx_pay_start <= 1'b0;
      tx_late <= 1'b0;
      tx_ts <= {NPL_TS_W{1'b0}};
    end else begin
      tx_pay_start <= 1'b0;
      tx_late <= 1'b0;

      if (clear) begin
        state_q <= ST_IDLE;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (arm_accept) begin
              state_q <= ST_CALC;
              calc_step_q <= 3'd0;
              immediate_q <= rrc_tx_immediate;
              rmarker_cycle_q <= rrc_tx_time[NPL_TS_W-1:NPL_TS_W-NPL_CYC_W];
              offset_q <= rrc_tx_immediate ? {NPL_LANE_W{1'b0}} :
                  rrc_tx_time[NPL_TICK_CHIP_LOG2+:NPL_LANE_W];
              ant_delay_q <= cfg[NPL_TX_ANT_DELAY_LSB+:NPL_TX_ANT_DELAY_W];
              margin_q <= margin_eff;
              k_q <= cfg_frm[NPL_FRM_K_LSB+:NPL_FRM_K_W];
              code_shift_q <= cfg_log2_spacing - 2'd2;
              n_pre_q <= cfg_n_pre;
              n_prefix_q <= {1'b0, cfg_n_pre} + {4'd0, cfg_n_sfd};
              n_sts_q <= cfg_frm[NPL_FRM_NSTS_LSB+:NPL_FRM_NSTS_W];
            end
          end

          ST_CALC: begin
            calc_step_q <= calc_step_q + 1'b1;
            case (calc_step_q)
              3'd0: begin
                product_q <= n_prefix_q * k_q;
                slot_last_q <= ({1'b0, k_q} << code_shift_q) - 1'b1;
                prefix_last_q <= n_prefix_q - 1'b1;
              end
              3'd1: begin
                lead_half_q  <= prefix_slots[0];
                gen_cycles_q <= (prefix_slots + 1'b1) >> 1;
              end
              3'd2: begin
                if (immediate_q)
                  start_cycle_q <= now_cycle + {{(NPL_CYC_W - NPL_TX_MARGIN_W) {1'b0}}, margin_q};
                else start_cycle_q <= rmarker_cycle_q - gen_cycles_wide - TX_LATENCY;
              end
              3'd3: begin
                rmarker_cycle_q <= start_cycle_q + gen_cycles_wide + TX_LATENCY;
                late_q <= !immediate_q &&
                    (start_ahead[NPL_CYC_W-1] || start_ahead < {{(NPL_CYC_W-NPL_TX_MARGIN_W){1'b0}}, margin_q});
              end
              default: begin
                if (late_q) begin
                  state_q <= ST_IDLE;
                  tx_late <= 1'b1;
                end else begin
                  state_q <= ST_WAIT;
                  tx_pay_start <= 1'b1;
                  tx_ts <= {rmarker_cycle_q, offset_q, {NPL_TICK_CHIP_LOG2{1'b0}}} +
                      {{(NPL_TS_W-NPL_TX_ANT_DELAY_W){1'b0}}, ant_delay_q};
                end
              end
            endcase
          end

          ST_WAIT: begin
            if (gen_start) state_q <= ST_RUN;
          end

          default: begin
            if (gen_done) state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_late_q <= 1'b0;
      st_sts_underrun_q <= 1'b0;
      st_pay_underrun_q <= 1'b0;
      st_arm_busy_q <= 1'b0;
      st_aborted_q <= 1'b0;
    end else begin
      if (arm_accept && !clear) begin
        st_late_q <= 1'b0;
        st_sts_underrun_q <= 1'b0;
        st_pay_underrun_q <= 1'b0;
        st_arm_busy_q <= 1'b0;
        st_aborted_q <= 1'b0;
      end
      if (tx_late) st_late_q <= 1'b1;
      if (sts_underrun) st_sts_underrun_q <= 1'b1;
      if (pay_underrun) st_pay_underrun_q <= 1'b1;
      if (rrc_tx_arm && state_q != ST_IDLE) st_arm_busy_q <= 1'b1;
      if (clear && state_q != ST_IDLE) st_aborted_q <= 1'b1;
    end
  end

  assign tx_busy = (state_q != ST_IDLE);

  // record status, read with tx_done or tx_late
  assign tx_status = late_q ? NPL_ST_TX_LATE :
      (st_sts_underrun_q || st_pay_underrun_q) ? NPL_ST_TX_UNDERRUN : NPL_ST_OK;

  assign tx_stat = {
    {(32 - NPL_CYC_W) {1'b0}},
    start_cycle_q,
    {(64 - NPL_TS_W) {1'b0}},
    tx_ts,
    {(32 - NPL_TX_ST_OFFSET_LSB - NPL_TX_ST_OFFSET_W) {1'b0}},
    offset_q,
    1'b0,
    st_aborted_q,
    st_arm_busy_q,
    st_pay_underrun_q,
    st_sts_underrun_q,
    st_late_q,
    tx_active,
    tx_busy
  };

  npl_tx_gen #(
      .STS_PULSES(STS_PULSES)
  ) u_gen (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (gen_start),
      .lead_half   (lead_half_q),
      .slot_last   (slot_last_q),
      .code_shift  (code_shift_q),
      .n_pre       (n_pre_q),
      .prefix_last (prefix_last_q),
      .n_sts       (n_sts_q),
      .code_tbl    (hif_code_tbl),
      .sfd_tbl     (hif_sfd_tbl),
      .sts_tx_rdy  (sts_tx_rdy),
      .sts_tx_pol  (sts_tx_pol),
      .pay_tx_rdy  (pay_tx_rdy),
      .pay_tx_bit  (pay_tx_bit),
      .pay_tx_last (pay_tx_last),
      .tx_sts_rd   (tx_sts_rd),
      .tx_pay_rd   (tx_pay_rd),
      .gen_chip    (gen_chip),
      .gen_mask    (gen_mask),
      .gen_last    (gen_last),
      .sts_underrun(sts_underrun),
      .pay_underrun(pay_underrun)
  );

  npl_tx_out u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .offset   (offset_q),
      .gen_chip (gen_chip),
      .gen_mask (gen_mask),
      .gen_last (gen_last),
      .tx_chip  (tx_chip),
      .tx_active(tx_active),
      .tx_done  (tx_done)
  );

endmodule
