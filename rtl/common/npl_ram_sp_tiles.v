module npl_ram_sp_tiles #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 32,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] bit_mask,
    output wire [ WIDTH-1:0] rdata
);

  localparam MACROS = 17;

  // single-port macros of the PDK: depth, width, area in um2
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 64;
        1, 2, 3, 4, 5: macro_depth = 256;
        6, 7, 8, 9: macro_depth = 512;
        10, 11, 12, 13: macro_depth = 1024;
        14: macro_depth = 2048;
        default: macro_depth = 4096;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        1, 6, 10, 15: macro_width = 8;
        2, 7, 11, 16: macro_width = 16;
        3, 8, 12: macro_width = 32;
        4: macro_width = 48;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 50489;
        1: macro_area = 17547;
        2: macro_area = 28127;
        3: macro_area = 49488;
        4: macro_area = 70850;
        5: macro_area = 93181;
        6: macro_area = 26138;
        7: macro_area = 45309;
        8: macro_area = 79720;
        9: macro_area = 150102;
        10: macro_area = 49419;
        11: macro_area = 79674;
        12: macro_area = 140183;
        13: macro_area = 263946;
        14: macro_area = 491634;
        15: macro_area = 146413;
        default: macro_area = 257609;
      endcase
    end
  endfunction

  // smallest total area, the earlier entry on a tie
  function integer best_macro;
    input integer depth;
    input integer width;
    integer index;
    integer area;
    integer best_area;
    begin
      best_macro = 0;
      best_area  = 0;
      for (index = 0; index < MACROS; index = index + 1) begin
        area = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
            ((width + macro_width(index) - 1) / macro_width(index)) * macro_area(index);
        if (index == 0 || area < best_area) begin
          best_macro = index;
          best_area  = area;
        end
      end
    end
  endfunction

  localparam CHOICE = best_macro(DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(CHOICE);
  localparam MACRO_WIDTH = macro_width(CHOICE);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam FULL_W = COLS * MACRO_WIDTH;

  wire [MACRO_AW-1:0] macro_addr;
  wire [ROW_W-1:0] row;

  // address bits above the macro pick the row
  generate
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_AW-1:0];
      assign row = addr[ADDR_W-1:MACRO_AW];
    end else if (ADDR_W < MACRO_AW) begin : g_short
      assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      assign row = 1'b0;
    end else begin : g_single
      assign macro_addr = addr;
      assign row = 1'b0;
    end
  endgenerate

  wire [FULL_W-1:0] wdata_full;
  wire [FULL_W-1:0] mask_full;
  wire [ROWS*FULL_W-1:0] dout_all;

  // unused columns of the last macro are never written
  generate
    if (FULL_W > WIDTH) begin : g_pad
      assign wdata_full = {{(FULL_W - WIDTH) {1'b0}}, wdata};
      assign mask_full  = {{(FULL_W - WIDTH) {1'b0}}, bit_mask};
    end else begin : g_exact
      assign wdata_full = wdata;
      assign mask_full  = bit_mask;
    end
  endgenerate

  // row of the last read selects the output
  reg [ROW_W-1:0] row_q;

  always @(posedge clk) begin
    if (en && !we) row_q <= row;
  end

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_INDEX = r;

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        npl_ram_sp_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk     (clk),
            .en      (en && (row == ROW_INDEX)),
            .we      (we),
            .addr    (macro_addr),
            .wdata   (wdata_full[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .bit_mask(mask_full[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata   (dout_all[(r*FULL_W)+(c*MACRO_WIDTH)+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  reg [WIDTH-1:0] rdata_mux;
  integer k;

  always @* begin
    rdata_mux = dout_all[WIDTH-1:0];
    for (k = 1; k < ROWS; k = k + 1) begin
      if (row_q == k[ROW_W-1:0]) rdata_mux = dout_all[k*FULL_W+:WIDTH];
    end
  end

  assign rdata = rdata_mux;

endmodule
