module npl_top_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        rx_en,
    input wire [15:0] tx_chip,
    input wire        tx_active,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        rrc_fifo_rsv
);

`include "npl_defs.vh"
`include "npl_regs.vh"
`include "npl_rec.vh"

  wire apb_done = psel && penable && pready;
  wire fifo_pop = apb_done && !pwrite && !pslverr && (paddr[15:2] == NPL_REG_FIFO_DATA[15:2]);

  // record framing of the words the host pops
  logic [NPL_REC_LEN_W-1:0] words_left;
  // every host arm and every scheduled operation takes one reservation and can end
  // in at most one RX record
  logic [31:0] rx_arms;
  logic [31:0] rx_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left <= '0;
      rx_arms <= '0;
      rx_records <= '0;
    end else begin
      if (rrc_fifo_rsv) rx_arms <= rx_arms + 1'b1;
      if (fifo_pop) begin
        if (words_left == 0) begin
          words_left <= prdata[NPL_REC_LEN_LSB+:NPL_REC_LEN_W];
          if (prdata[NPL_REC_TYPE_LSB+:NPL_RTYPE_W] == NPL_RTYPE_RX) rx_records <= rx_records + 1'b1;
        end else begin
          words_left <= words_left - 1'b1;
        end
      end
    end
  end

  // transmit output
  tx_chip_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_active |-> tx_chip == '0)
  else $error("tx_chip nonzero while tx_active is low");

  // half duplex
  no_tx_in_rx_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_active && rx_en))
  else $error("transmission overlaps an open receive window");

  // one record per armed receive
  no_extra_rx_record :
  assert property (@(posedge clk) disable iff (!rst_n) rx_records <= rx_arms)
  else $error("more RX records than armed receives");

  rx_record_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop && words_left == 0 && prdata[NPL_REC_TYPE_LSB+:NPL_RTYPE_W] == NPL_RTYPE_RX
      |-> prdata[NPL_REC_LEN_LSB+:NPL_REC_LEN_W] <= NPL_RX_MAX_WORDS)
  else $error("RX record longer than its maximum");

  // apb
  pready_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) pready && penable |-> psel)
  else $error("pready outside a transfer");

endmodule

bind npl_top npl_top_chk u_npl_top_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rx_en    (rx_en),
    .tx_chip  (tx_chip),
    .tx_active(tx_active),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .rrc_fifo_rsv(rrc_fifo_rsv)
);
