// The PDK's single-port SRAM macros by name, each on the project's own model, so that a
// netlist simulates without the kit's behavioural files.
`define NPL_SRAM_MACRO(name, depth, width)                  \
module name (                                               \
    input  wire                     A_CLK,                  \
    input  wire                     A_MEN,                  \
    input  wire                     A_WEN,                  \
    input  wire                     A_REN,                  \
    input  wire [$clog2(depth)-1:0] A_ADDR,                 \
    input  wire [        width-1:0] A_DIN,                  \
    input  wire                     A_DLY,                  \
    output wire [        width-1:0] A_DOUT,                 \
    input  wire [        width-1:0] A_BM,                   \
    input  wire                     A_BIST_CLK,             \
    input  wire                     A_BIST_EN,              \
    input  wire                     A_BIST_MEN,             \
    input  wire                     A_BIST_WEN,             \
    input  wire                     A_BIST_REN,             \
    input  wire [$clog2(depth)-1:0] A_BIST_ADDR,            \
    input  wire [        width-1:0] A_BIST_DIN,             \
    input  wire [        width-1:0] A_BIST_BM               \
);                                                          \
  npl_sram_model #(                                         \
      .DEPTH(depth),                                        \
      .WIDTH(width)                                         \
  ) u_model (                                               \
      .A_CLK      (A_CLK),                                  \
      .A_MEN      (A_MEN),                                  \
      .A_WEN      (A_WEN),                                  \
      .A_REN      (A_REN),                                  \
      .A_ADDR     (A_ADDR),                                 \
      .A_DIN      (A_DIN),                                  \
      .A_DLY      (A_DLY),                                  \
      .A_DOUT     (A_DOUT),                                 \
      .A_BM       (A_BM),                                   \
      .A_BIST_CLK (A_BIST_CLK),                             \
      .A_BIST_EN  (A_BIST_EN),                              \
      .A_BIST_MEN (A_BIST_MEN),                             \
      .A_BIST_WEN (A_BIST_WEN),                             \
      .A_BIST_REN (A_BIST_REN),                             \
      .A_BIST_ADDR(A_BIST_ADDR),                            \
      .A_BIST_DIN (A_BIST_DIN),                             \
      .A_BIST_BM  (A_BIST_BM)                               \
  );                                                        \
endmodule

`NPL_SRAM_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist, 256, 8)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist, 256, 16)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 32)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist, 256, 48)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist, 512, 8)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 64)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist, 1024, 8)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist, 4096, 8)
`NPL_SRAM_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 16)

`undef NPL_SRAM_MACRO
