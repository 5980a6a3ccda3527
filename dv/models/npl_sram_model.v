module npl_sram_model #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
) (
    input  wire                     A_CLK,
    input  wire                     A_MEN,
    input  wire                     A_WEN,
    input  wire                     A_REN,
    input  wire [$clog2(DEPTH)-1:0] A_ADDR,
    input  wire [        WIDTH-1:0] A_DIN,
    input  wire                     A_DLY,
    output reg  [        WIDTH-1:0] A_DOUT,
    input  wire [        WIDTH-1:0] A_BM,
    input  wire                     A_BIST_CLK,
    input  wire                     A_BIST_EN,
    input  wire                     A_BIST_MEN,
    input  wire                     A_BIST_WEN,
    input  wire                     A_BIST_REN,
    input  wire [$clog2(DEPTH)-1:0] A_BIST_ADDR,
    input  wire [        WIDTH-1:0] A_BIST_DIN,
    input  wire [        WIDTH-1:0] A_BIST_BM
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // write through when read and write are both enabled, as the macro does
  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN) A_DOUT <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      A_DOUT <= memory[A_ADDR];
    end
  end

  always @(posedge A_CLK) begin
    if (A_BIST_EN) $error("%m: bist port enabled");
    if (A_MEN && !A_DLY) $error("%m: delay pin low");
  end

endmodule
