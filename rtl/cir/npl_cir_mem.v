module npl_cir_mem #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    srst,
    fp_cir_rd,
    fp_cir_bank,
    fp_cir_row,
    hif_cir_rd,
    hif_cir_bank,
    hif_cir_tap,
    acc_busy,
    rd_copy,
    len_pre,
    len_sts,
    act_s1,
    search_s1,
    bank_s1,
    first_s1,
    copy_s1,
    tail_s1,
    half_s1,
    row_s1,
    tb_s1,
    act_s6,
    search_s6,
    bank_s6,
    copy_s6,
    commit_s6,
    tail_s6,
    half_s6,
    row_s6,
    tb_s6,
    wr_res,
    wr_seg,
    ram_rdata,
    tail_a_s2,
    tail_b_s2,
    cir_fp_rvld,
    cir_fp_rdata,
    cir_hif_rvld,
    cir_hif_rdata
);

  `include "npl_defs.vh"

  localparam CW = NPL_CIR_W;
  localparam WORD_W = 2 * CW;
  localparam BLOCK_W = 4 * WORD_W;
  localparam ROW_W = 2 * BLOCK_W;
  localparam ROWS = CIR_TAPS / 8;
  localparam RADDR_W = $clog2(ROWS);
  localparam BLK_W = NPL_TAP_W - 2;
  localparam TAIL_TAPS = 48;
  localparam TAIL_BLOCKS = TAIL_TAPS / 4;
  localparam TB_W = 4;
  localparam MACROS = 8;

  localparam REQ_ACC_RD = 0;
  localparam REQ_ACC_WR = 1;
  localparam REQ_FP = 2;
  localparam REQ_HIF = 3;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire fp_cir_rd;
  input wire fp_cir_bank;
  input wire [NPL_TAP_W-4:0] fp_cir_row;
  input wire hif_cir_rd;
  input wire hif_cir_bank;
  input wire [NPL_TAP_W-1:0] hif_cir_tap;
  input wire [1:0] acc_busy;
  input wire [1:0] rd_copy;
  input wire [NPL_TAP_W:0] len_pre;
  input wire [NPL_TAP_W:0] len_sts;
  input wire [1:0] act_s1;
  input wire [1:0] search_s1;
  input wire [1:0] bank_s1;
  input wire [1:0] first_s1;
  input wire [1:0] copy_s1;
  input wire [1:0] tail_s1;
  input wire [1:0] half_s1;
  input wire [2*RADDR_W-1:0] row_s1;
  input wire [2*TB_W-1:0] tb_s1;
  input wire [1:0] act_s6;
  input wire [1:0] search_s6;
  input wire [1:0] bank_s6;
  input wire [1:0] copy_s6;
  input wire [1:0] commit_s6;
  input wire [1:0] tail_s6;
  input wire [1:0] half_s6;
  input wire [2*RADDR_W-1:0] row_s6;
  input wire [2*TB_W-1:0] tb_s6;
  input wire [2*BLOCK_W-1:0] wr_res;
  input wire [2*BLOCK_W-1:0] wr_seg;
  output wire [MACROS*BLOCK_W-1:0] ram_rdata;
  output reg [2*BLOCK_W-1:0] tail_a_s2;
  output reg [2*BLOCK_W-1:0] tail_b_s2;
  output reg cir_fp_rvld;
  output reg [ROW_W-1:0] cir_fp_rdata;
  output reg cir_hif_rvld;
  output reg [31:0] cir_hif_rdata;

  integer g;

  wire [NPL_TAP_W:0] bank_len[0:1];
  assign bank_len[0] = len_pre;
  assign bank_len[1] = len_sts;

  // tail registers, the last taps of every symbol
  reg [BLOCK_W-1:0] tail_pre[0:TAIL_BLOCKS-1];
  reg [BLOCK_W-1:0] tail_sts[0:TAIL_BLOCKS-1];

  always @(posedge clk) begin
    for (g = 0; g < 2; g = g + 1) begin
      tail_a_s2[g*BLOCK_W+:BLOCK_W] <= bank_s1[g] ? tail_sts[tb_s1[g*TB_W+:TB_W]] : tail_pre[tb_s1[g*TB_W+:TB_W]];
      tail_b_s2[g*BLOCK_W+:BLOCK_W] <= tail_sts[tb_s1[g*TB_W+:TB_W]];
    end
  end

  // tail writes
  always @(posedge clk) begin
    for (g = 0; g < 2; g = g + 1) begin
      if (act_s6[g] && tail_s6[g] && commit_s6[g]) begin
        if (search_s6[g]) begin
          tail_pre[tb_s6[g*TB_W+:TB_W]] <= wr_res[g*BLOCK_W+:BLOCK_W];
          tail_sts[tb_s6[g*TB_W+:TB_W]] <= wr_seg[g*BLOCK_W+:BLOCK_W];
        end else if (bank_s6[g]) begin
          tail_sts[tb_s6[g*TB_W+:TB_W]] <= wr_res[g*BLOCK_W+:BLOCK_W];
        end else begin
          tail_pre[tb_s6[g*TB_W+:TB_W]] <= wr_res[g*BLOCK_W+:BLOCK_W];
        end
      end
    end
  end

  // read ports, registered requests
  reg fp_rd_r1;
  reg fp_bank_r1;
  reg [NPL_TAP_W-4:0] fp_row_r1;
  reg hif_rd_r1;
  reg hif_bank_r1;
  reg [NPL_TAP_W-1:0] hif_tap_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_rd_r1  <= 1'b0;
      hif_rd_r1 <= 1'b0;
    end else begin
      fp_rd_r1  <= fp_cir_rd && !srst;
      hif_rd_r1 <= hif_cir_rd && !srst;
    end
  end

  always @(posedge clk) begin
    fp_bank_r1  <= fp_cir_bank;
    fp_row_r1   <= fp_cir_row;
    hif_bank_r1 <= hif_cir_bank;
    hif_tap_r1  <= hif_cir_tap;
  end

  wire fp_ram_ok = fp_rd_r1 && !acc_busy[fp_bank_r1];
  wire hif_ram_ok = hif_rd_r1 && !acc_busy[hif_bank_r1] && !(fp_rd_r1 && fp_bank_r1 == hif_bank_r1);
  wire [RADDR_W-1:0] hif_row_r1 = hif_tap_r1[RADDR_W+2:3];

  // macros: bank, copy, half
  genvar bank_g;
  genvar copy_g;
  genvar half_g;
  generate
    for (bank_g = 0; bank_g < 2; bank_g = bank_g + 1) begin : g_bank
      for (copy_g = 0; copy_g < 2; copy_g = copy_g + 1) begin : g_copy
        for (half_g = 0; half_g < 2; half_g = half_g + 1) begin : g_half
          localparam M = bank_g * 4 + copy_g * 2 + half_g;
          reg [3:0] req;
          reg we;
          reg [RADDR_W-1:0] addr;
          reg [BLOCK_W-1:0] wdata;
          integer gs;

          always @(*) begin
            req   = 4'b0000;
            we    = 1'b0;
            addr  = {RADDR_W{1'b0}};
            wdata = {BLOCK_W{1'b0}};
            for (gs = 0; gs < 2; gs = gs + 1) begin
              if (act_s1[gs] && !tail_s1[gs] && !first_s1[gs] && copy_s1[gs] == copy_g[0] &&
                  half_s1[gs] == half_g[0] && (bank_s1[gs] == bank_g[0] || search_s1[gs])) begin
                req[REQ_ACC_RD] = 1'b1;
                addr            = row_s1[gs*RADDR_W+:RADDR_W];
              end
              if (act_s6[gs] && !tail_s6[gs] && copy_s6[gs] != copy_g[0] && half_s6[gs] == half_g[0] &&
                  (bank_s6[gs] == bank_g[0] || search_s6[gs])) begin
                req[REQ_ACC_WR] = 1'b1;
                we = 1'b1;
                addr = row_s6[gs*RADDR_W+:RADDR_W];
                wdata           = (bank_g == 1 && search_s6[gs]) ? wr_seg[gs*BLOCK_W+:BLOCK_W] :
                                                                   wr_res[gs*BLOCK_W+:BLOCK_W];
              end
            end
            if (fp_ram_ok && fp_bank_r1 == bank_g[0] && rd_copy[bank_g] == copy_g[0]) begin
              req[REQ_FP] = 1'b1;
              addr        = fp_row_r1[RADDR_W-1:0];
            end
            if (hif_ram_ok && hif_bank_r1 == bank_g[0] && rd_copy[bank_g] == copy_g[0] &&
                hif_tap_r1[2] == half_g[0]) begin
              req[REQ_HIF] = 1'b1;
              addr         = hif_row_r1;
            end
          end

          npl_ram_sp #(
              .DEPTH (ROWS),
              .WIDTH (BLOCK_W),
              .MASK_W(1),
              .REQ_W (4)
          ) u_ram (
              .clk  (clk),
              .req  (req),
              .en   (|req),
              .we   (we),
              .addr (addr),
              .wdata(wdata),
              .wmask(1'b1),
              .rdata(ram_rdata[M*BLOCK_W+:BLOCK_W])
          );
        end
      end
    end
  endgenerate

  // read port data
  reg fp_rd_r2;
  reg fp_bank_r2;
  reg hif_rd_r2;
  reg hif_bank_r2;
  reg [2:0] hif_tap_r2;
  reg [ROW_W-1:0] fp_tail_r2;
  reg [BLOCK_W-1:0] hif_tail_r2;
  reg [1:0] fp_copy_r2;
  reg hif_copy_r2;

  wire [NPL_TAP_W:0] fp_tail_start = bank_len[fp_bank_r1] - TAIL_TAPS[NPL_TAP_W:0];
  wire [NPL_TAP_W:0] hif_tail_start = bank_len[hif_bank_r1] - TAIL_TAPS[NPL_TAP_W:0];
  wire [BLK_W:0] fp_tail_blk = fp_tail_start[NPL_TAP_W:2];
  wire [BLK_W:0] hif_tail_blk = hif_tail_start[NPL_TAP_W:2];
  wire [BLK_W:0] fp_blk0 = {1'b0, fp_row_r1, 1'b0};
  wire [BLK_W:0] fp_blk1 = {1'b0, fp_row_r1, 1'b1};
  wire [BLK_W:0] hif_blk = {1'b0, hif_tap_r1[NPL_TAP_W-1:2]};
  wire [TB_W-1:0] fp_tb0 = fp_blk0[TB_W-1:0] - fp_tail_blk[TB_W-1:0];
  wire [TB_W-1:0] fp_tb1 = fp_blk1[TB_W-1:0] - fp_tail_blk[TB_W-1:0];
  wire [TB_W-1:0] hif_tb = hif_blk[TB_W-1:0] - hif_tail_blk[TB_W-1:0];
  wire [NPL_TAP_W:0] fp_len = bank_len[fp_bank_r1];
  wire [NPL_TAP_W:0] hif_len = bank_len[hif_bank_r1];
  wire [BLK_W:0] fp_len_blk = fp_len[NPL_TAP_W:2];
  wire [BLK_W:0] hif_len_blk = hif_len[NPL_TAP_W:2];

  // symbol lengths are multiples of four taps
  wire unused_low = &{1'b0, fp_tail_start[1:0], hif_tail_start[1:0], fp_len[1:0], hif_len[1:0]};

  reg [1:0] fp_src_r2;
  reg [1:0] fp_zero_r2;
  reg hif_src_r2;
  reg hif_zero_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_rd_r2  <= 1'b0;
      hif_rd_r2 <= 1'b0;
    end else begin
      fp_rd_r2  <= fp_rd_r1 && !srst;
      hif_rd_r2 <= hif_rd_r1 && !srst;
    end
  end

  always @(posedge clk) begin
    fp_bank_r2 <= fp_bank_r1;
    fp_copy_r2 <= {2{rd_copy[fp_bank_r1]}};
    fp_src_r2[0] <= fp_blk0 >= fp_tail_blk;
    fp_src_r2[1] <= fp_blk1 >= fp_tail_blk;
    fp_zero_r2[0] <= !fp_ram_ok || fp_blk0 >= fp_len_blk;
    fp_zero_r2[1] <= !fp_ram_ok || fp_blk1 >= fp_len_blk;
    fp_tail_r2 <= {
      fp_bank_r1 ? tail_sts[fp_tb1] : tail_pre[fp_tb1],
      fp_bank_r1 ? tail_sts[fp_tb0] : tail_pre[fp_tb0]
    };
    hif_bank_r2 <= hif_bank_r1;
    hif_tap_r2 <= hif_tap_r1[2:0];
    hif_copy_r2 <= rd_copy[hif_bank_r1];
    hif_src_r2 <= hif_blk >= hif_tail_blk;
    hif_zero_r2 <= !hif_ram_ok || hif_blk >= hif_len_blk;
    hif_tail_r2 <= hif_bank_r1 ? tail_sts[hif_tb] : tail_pre[hif_tb];
  end

  wire [BLOCK_W-1:0] fp_ram0 = ram_rdata[{fp_bank_r2, fp_copy_r2[0], 1'b0}*BLOCK_W+:BLOCK_W];
  wire [BLOCK_W-1:0] fp_ram1 = ram_rdata[{fp_bank_r2, fp_copy_r2[1], 1'b1}*BLOCK_W+:BLOCK_W];
  wire [BLOCK_W-1:0] hif_ram = ram_rdata[{hif_bank_r2, hif_copy_r2, hif_tap_r2[2]}*BLOCK_W+:BLOCK_W];
  wire [BLOCK_W-1:0] hif_block = hif_src_r2 ? hif_tail_r2 : hif_ram;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_fp_rvld  <= 1'b0;
      cir_hif_rvld <= 1'b0;
    end else begin
      cir_fp_rvld  <= fp_rd_r2 && !srst;
      cir_hif_rvld <= hif_rd_r2 && !srst;
    end
  end

  always @(posedge clk) begin
    cir_fp_rdata[0+:BLOCK_W] <= fp_zero_r2[0] ? {BLOCK_W{1'b0}} :
                                fp_src_r2[0] ? fp_tail_r2[0+:BLOCK_W] : fp_ram0;
    cir_fp_rdata[BLOCK_W+:BLOCK_W] <= fp_zero_r2[1] ? {BLOCK_W{1'b0}} :
                                      fp_src_r2[1] ? fp_tail_r2[BLOCK_W+:BLOCK_W] : fp_ram1;
    cir_hif_rdata <= hif_zero_r2 ? 32'd0 : hif_block[hif_tap_r2[1:0]*WORD_W+:WORD_W];
  end

endmodule
