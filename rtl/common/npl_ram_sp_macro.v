module npl_ram_sp_macro #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire [        WIDTH-1:0] bit_mask,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);

  wire [ADDR_W-1:0] bist_addr = {ADDR_W{1'b0}};
  wire [ WIDTH-1:0] bist_data = {WIDTH{1'b0}};

  // the read enable stays low on writes so that the output keeps the last read
  `define NPL_SRAM(name)     \
  name u_sram (             \
      .A_CLK      (clk),     \
      .A_MEN      (en),      \
      .A_WEN      (we),      \
      .A_REN      (!we),     \
      .A_ADDR     (addr),    \
      .A_DIN      (wdata),   \
      .A_DLY      (1'b1),    \
      .A_DOUT     (rdata),   \
      .A_BM       (bit_mask),\
      .A_BIST_CLK (1'b0),    \
      .A_BIST_EN  (1'b0),    \
      .A_BIST_MEN (1'b0),    \
      .A_BIST_WEN (1'b0),    \
      .A_BIST_REN (1'b0),    \
      .A_BIST_ADDR(bist_addr),\
      .A_BIST_DIN (bist_data),\
      .A_BIST_BM  (bist_data) \
  );

  generate
`ifdef NPL_SRAM_MODEL
    begin : g_model
      npl_sram_model #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_sram (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (!we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       (bit_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(bist_addr),
          .A_BIST_DIN (bist_data),
          .A_BIST_BM  (bist_data)
      );
    end
`else
    if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      `NPL_SRAM(RM_IHPSG13_1P_64x64_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
      `NPL_SRAM(RM_IHPSG13_1P_256x8_c3_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      `NPL_SRAM(RM_IHPSG13_1P_256x16_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      `NPL_SRAM(RM_IHPSG13_1P_256x32_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
      `NPL_SRAM(RM_IHPSG13_1P_256x48_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
      `NPL_SRAM(RM_IHPSG13_1P_256x64_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      `NPL_SRAM(RM_IHPSG13_1P_512x8_c3_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      `NPL_SRAM(RM_IHPSG13_1P_512x16_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
      `NPL_SRAM(RM_IHPSG13_1P_512x32_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
      `NPL_SRAM(RM_IHPSG13_1P_512x64_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      `NPL_SRAM(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      `NPL_SRAM(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      `NPL_SRAM(RM_IHPSG13_1P_1024x32_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
      `NPL_SRAM(RM_IHPSG13_1P_1024x64_c2_bm_bist)
    end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
      `NPL_SRAM(RM_IHPSG13_1P_2048x64_c2_bm_bist)
    end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
      `NPL_SRAM(RM_IHPSG13_1P_4096x8_c3_bm_bist)
    end else begin : g_4096x16
      `NPL_SRAM(RM_IHPSG13_1P_4096x16_c3_bm_bist)
    end
`endif
  endgenerate

  `undef NPL_SRAM

endmodule
