module npl_ram_sp #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 32,
    parameter MASK_W = 1,
    parameter REQ_W  = 1,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire [ REQ_W-1:0] req,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [MASK_W-1:0] wmask,
    output wire [ WIDTH-1:0] rdata
);

  localparam LANE_W = WIDTH / MASK_W;

  wire [WIDTH-1:0] bit_mask;

  genvar lane;
  generate
    for (lane = 0; lane < MASK_W; lane = lane + 1) begin : g_mask
      assign bit_mask[lane*LANE_W+:LANE_W] = {LANE_W{wmask[lane]}};
    end
  endgenerate

`ifdef NPL_SYNTH_MACROS
  localparam USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      npl_ram_sp_tiles #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk     (clk),
          .en      (en),
          .we      (we),
          .addr    (addr),
          .wdata   (wdata),
          .bit_mask(bit_mask),
          .rdata   (rdata)
      );
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;
      integer b;

      always @(posedge clk) begin
        if (en && we) begin
          for (b = 0; b < WIDTH; b = b + 1) begin
            if (bit_mask[b]) mem[addr][b] <= wdata[b];
          end
        end
        if (en && !we) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
