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
    input logic        hif_key_wr
);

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
    .hif_key_wr(hif_key_wr)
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
