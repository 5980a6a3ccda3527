module npl_hif_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        hif_srst,
    input logic [ 7:0] hif_cmd,
    input logic        hif_cir_rd,
    input logic        hif_key_wr,
    input logic        rrc_busy,
    input logic        rrc_sess_run,
    input logic [253:0] hif_code_tbl,
    input logic [ 31:0] hif_sfd_tbl,
    input logic [895:0] hif_sts_map,
    input logic [255:0] hif_cfg_frm,
    input logic [255:0] hif_cfg_trk,
    input logic [255:0] hif_cfg_sfd
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_trk_regs.vh"
  `include "npl_sfd_regs.vh"

  localparam logic [15:0] TRK_BASE = NPL_UNIT_BASE + NPL_UNIT_TRK * NPL_UNIT_STRIDE;
  localparam logic [15:0] SFD_BASE = NPL_UNIT_BASE + NPL_UNIT_SFD * NPL_UNIT_STRIDE;
  localparam logic [15:0] FRM_BASE = NPL_UNIT_BASE + NPL_UNIT_FRM * NPL_UNIT_STRIDE;

  function automatic logic locked_address(input logic [15:0] address);
    return (address >= NPL_CODE_TBL_BASE && address <= NPL_CODE_TBL_BASE + 16'h1C)
        || address == NPL_SFD_TBL_BASE
        || (address >= NPL_STS_MAP_BASE && address <= NPL_STS_MAP_BASE + 16'h6C)
        || (address >= FRM_BASE && address <= FRM_BASE + 16'h1C)
        || address == TRK_BASE || address == TRK_BASE + 16'h4 || address == SFD_BASE;
  endfunction

  function automatic logic zk_win_ok(input logic [2:0] window);
    return window >= 3'd2 && window <= 3'd4;
  endfunction

  logic lock;
  logic write_ends;
  logic [2:0] zk_win_written;

  assign lock = rrc_busy || rrc_sess_run;
  assign write_ends = psel && penable && pready && pwrite;
  assign zk_win_written = pwdata[NPL_SFD_ZK_WIN_LSB%32+:NPL_SFD_ZK_WIN_W];

  // slave side of the protocol
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("%m: pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("%m: pslverr without pready");

  a_error_reads_zero :
  assert property (@(posedge clk) pready && pslverr |-> prdata == 32'd0)
  else $error("%m: read data %h with pslverr", prdata);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("%m: pready during reset");

  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && !penable ##1 psel && penable |-> ##[0:8] pready)
  else $error("%m: access not ended within 8 wait cycles");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({pready, pslverr, hif_srst, hif_cmd, hif_cir_rd, hif_key_wr}))
  else $error("%m: unknown control output");

  // master side, which the testbench drives
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("%m: setup phase not followed by an access phase");

  a_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(paddr)
                   && $stable(pwrite) && $stable(pwdata))
  else $error("%m: transfer changed during a wait");

  // commands are single-cycle pulses, the soft reset lasts 16 cycles
  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hif_cmd != 8'd0 |=> hif_cmd == 8'd0)
  else $error("%m: command held for more than one cycle");

  a_srst_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(hif_srst) |-> hif_srst [* 16])
  else $error("%m: soft reset shorter than 16 cycles");

  // configuration lock and refused values
  a_locked_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_ends && lock && locked_address(paddr) |-> pslverr)
  else $error("%m: write to %h taken while the configuration is locked", paddr);

  a_locked_settings_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lock |=> $stable({hif_code_tbl, hif_sfd_tbl, hif_sts_map, hif_cfg_frm,
                                     hif_cfg_trk[63:0], hif_cfg_sfd[31:0]}))
  else $error("%m: locked setting changed");

  a_fine_d8_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_ends && paddr == TRK_BASE && pwdata[NPL_TRK_FINE_D8] |-> pslverr)
  else $error("%m: FINE_D8 = 1 taken");

  a_zk_win_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_ends && paddr == SFD_BASE && !zk_win_ok(zk_win_written) |-> pslverr)
  else $error("%m: ZK_WIN %0d taken", zk_win_written);

  a_refused_values_absent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !hif_cfg_trk[NPL_TRK_FINE_D8]
                   && zk_win_ok(hif_cfg_sfd[NPL_SFD_ZK_WIN_LSB+:NPL_SFD_ZK_WIN_W]))
  else $error("%m: a refused tracker value is held");

  a_status_shows_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && pready && !pwrite && !pslverr && paddr == NPL_REG_STATUS
                   |-> prdata[NPL_STATUS_LOCK] == $past(lock))
  else $error("%m: STATUS.LOCK differs from the lock of the setup cycle");

  a_cir_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hif_cir_rd |=> !hif_cir_rd)
  else $error("%m: cir read request held");

endmodule

bind npl_hif npl_hif_chk u_hif_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .hif_srst  (hif_srst),
    .hif_cmd   (hif_cmd),
    .hif_cir_rd(hif_cir_rd),
    .hif_key_wr(hif_key_wr),
    .rrc_busy(rrc_busy),
    .rrc_sess_run(rrc_sess_run),
    .hif_code_tbl(hif_code_tbl),
    .hif_sfd_tbl(hif_sfd_tbl),
    .hif_sts_map(hif_sts_map),
    .hif_cfg_frm(hif_cfg_frm),
    .hif_cfg_trk(hif_cfg_trk),
    .hif_cfg_sfd(hif_cfg_sfd)
);

module npl_hif_fifo_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       full,
    input logic       pop,
    input logic       head_req,
    input logic       head_ok,
    input logic [9:0] used,
    input logic [10:0] rsv_count,
    input logic       row_done,
    input logic       row_vld,
    input logic       ram_write
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("%m: push into a full fifo");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ok)
  else $error("%m: pop without a word");

  a_reserved_fits :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, used} + rsv_count <= 11'd512)
  else $error("%m: %0d words used and %0d reserved", used, rsv_count);

  a_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_done && row_vld && !ram_write))
  else $error("%m: completed row overwritten before it was written");

  a_setup_or_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_req && pop))
  else $error("%m: head fetch and pop in one cycle");

endmodule

bind npl_hif_fifo npl_hif_fifo_chk u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .full     (full),
    .pop      (pop),
    .head_req (head_req),
    .head_ok  (head_ok),
    .used     (used),
    .rsv_count(rsv_count),
    .row_done (row_done),
    .row_vld  (row_vld),
    .ram_write(ram_write)
);
