module npl_rrc_pick #(
    parameter SESSIONS = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [   SESSIONS-1:0] sess_valid,
    input  wire [SESSIONS*40-1:0] sess_time,
    output wire                   pick_any,
    output wire [            2:0] pick_index,
    output wire [           39:0] pick_time
);

  `include "npl_defs.vh"

  localparam LEAVES = 8;
  localparam ENTRY_W = 1 + NPL_SESS_W + NPL_TS_W;
  localparam VALID_BIT = ENTRY_W - 1;
  localparam INDEX_LSB = NPL_TS_W;

  wire [LEAVES*ENTRY_W-1:0] leaf;
  reg  [     4*ENTRY_W-1:0] level_s1;
  reg  [     2*ENTRY_W-1:0] level_s2;
  reg  [       ENTRY_W-1:0] level_s3;

  // the right entry wins only when it is valid and strictly earlier, so ties go to
  // the lower index
  function [ENTRY_W-1:0] earlier;
    input [ENTRY_W-1:0] left;
    input [ENTRY_W-1:0] right;
    reg [NPL_TS_W-1:0] diff;
    begin
      diff = right[NPL_TS_W-1:0] - left[NPL_TS_W-1:0];
      if (right[VALID_BIT] && (!left[VALID_BIT] || diff[NPL_TS_W-1])) earlier = right;
      else earlier = left;
    end
  endfunction

  // leaves, padded with invalid entries
  genvar n;
  generate
    for (n = 0; n < LEAVES; n = n + 1) begin : g_leaf
      localparam [NPL_SESS_W-1:0] INDEX = n;
      if (n < SESSIONS) begin : g_used
        assign leaf[n*ENTRY_W+:ENTRY_W] = {sess_valid[n], INDEX, sess_time[n*NPL_TS_W+:NPL_TS_W]};
      end else begin : g_pad
        assign leaf[n*ENTRY_W+:ENTRY_W] = {1'b0, INDEX, {NPL_TS_W{1'b0}}};
      end
    end

    for (n = 0; n < 4; n = n + 1) begin : g_level1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) level_s1[n*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        else
          level_s1[n*ENTRY_W+:ENTRY_W] <= earlier(
              leaf[2*n*ENTRY_W+:ENTRY_W], leaf[(2*n+1)*ENTRY_W+:ENTRY_W]
          );
      end
    end

    for (n = 0; n < 2; n = n + 1) begin : g_level2
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) level_s2[n*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        else
          level_s2[n*ENTRY_W+:ENTRY_W] <= earlier(
              level_s1[2*n*ENTRY_W+:ENTRY_W], level_s1[(2*n+1)*ENTRY_W+:ENTRY_W]
          );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_s3 <= {ENTRY_W{1'b0}};
    else level_s3 <= earlier(level_s2[0+:ENTRY_W], level_s2[ENTRY_W+:ENTRY_W]);
  end

  assign pick_any   = level_s3[VALID_BIT];
  assign pick_index = level_s3[INDEX_LSB+:NPL_SESS_W];
  assign pick_time  = level_s3[NPL_TS_W-1:0];

endmodule
