module npl_tx_out (
    clk,
    rst_n,
    clear,
    offset,
    gen_chip,
    gen_mask,
    gen_last,
    tx_chip,
    tx_active,
    tx_done
);

  `include "npl_defs.vh"

  localparam CHIPS_W = NPL_LANES * NPL_TERN_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [NPL_LANE_W-1:0] offset;
  input wire [CHIPS_W-1:0] gen_chip;
  input wire [NPL_LANES-1:0] gen_mask;
  input wire gen_last;
  output reg [CHIPS_W-1:0] tx_chip;
  output reg tx_active;
  output reg tx_done;

  reg [CHIPS_W-1:0] prev_chip_q;
  reg [NPL_LANES-1:0] prev_mask_q;
  reg tail_q;
  reg last_q;

  // output lane j carries generated lane j - offset, from the previous cycle below the offset
  wire [2*CHIPS_W-1:0] chip_pair = {gen_chip, prev_chip_q};
  wire [2*NPL_LANES-1:0] mask_pair = {gen_mask, prev_mask_q};
  wire [3:0] shift = 4'd8 - {1'b0, offset};
  wire [CHIPS_W-1:0] chip_shifted = chip_pair[NPL_TERN_W*shift+:CHIPS_W];
  wire [NPL_LANES-1:0] out_mask = mask_pair[shift+:NPL_LANES];
  wire last_now = (gen_last && offset == 0) || tail_q;

  reg [CHIPS_W-1:0] out_chip;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < NPL_LANES; lane = lane + 1) begin
      out_chip[NPL_TERN_W*lane+:NPL_TERN_W] =
          out_mask[lane] ? chip_shifted[NPL_TERN_W*lane+:NPL_TERN_W] : NPL_TERN_ZERO;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_chip_q <= {CHIPS_W{1'b0}};
      prev_mask_q <= {NPL_LANES{1'b0}};
      tail_q <= 1'b0;
      last_q <= 1'b0;
      tx_chip <= {CHIPS_W{1'b0}};
      tx_active <= 1'b0;
      tx_done <= 1'b0;
    end else if (clear) begin
      prev_chip_q <= {CHIPS_W{1'b0}};
      prev_mask_q <= {NPL_LANES{1'b0}};
      tail_q <= 1'b0;
      last_q <= 1'b0;
      tx_chip <= {CHIPS_W{1'b0}};
      tx_active <= 1'b0;
      tx_done <= 1'b0;
    end else begin
      prev_chip_q <= gen_chip;
      prev_mask_q <= gen_mask;
      tail_q <= gen_last && offset != 0;
      last_q <= last_now;
      tx_chip <= out_chip;
      tx_active <= |out_mask;
      tx_done <= last_q;
    end
  end

endmodule
