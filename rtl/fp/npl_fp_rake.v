module npl_fp_rake #(
    parameter CIR_TAPS = 1016,
    parameter CW = 16,
    parameter BUF_W = 6,
    parameter RAKE_SPAN = 32
) (
    clk,
    rst_n,
    stop,
    go,
    cfg_rake_n,
    cfg_rake_win,
    first_tap,
    buf_pow_flat,
    buf_tap_flat,
    busy,
    count,
    finger_tap_flat,
    finger_h_flat
);

  `include "npl_defs.vh"

  localparam WORD_W = 2 * CW;
  localparam POW_W = 2 * CW;
  localparam BUF_TAPS = 1 << BUF_W;

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire go;
  input wire [4:0] cfg_rake_n;
  input wire [5:0] cfg_rake_win;
  input wire [NPL_TAP_W-1:0] first_tap;
  input wire [BUF_TAPS*POW_W-1:0] buf_pow_flat;
  input wire [BUF_TAPS*WORD_W-1:0] buf_tap_flat;
  output reg busy;
  output reg [4:0] count;
  output wire [NPL_RAKE_N*NPL_TAP_W-1:0] finger_tap_flat;
  output wire [NPL_RAKE_N*WORD_W-1:0] finger_h_flat;

  wire [POW_W-1:0] buf_pow[0:BUF_TAPS-1];
  wire [WORD_W-1:0] buf_tap[0:BUF_TAPS-1];

  genvar entry;
  generate
    for (entry = 0; entry < BUF_TAPS; entry = entry + 1) begin : g_buf
      assign buf_pow[entry] = buf_pow_flat[entry*POW_W+:POW_W];
      assign buf_tap[entry] = buf_tap_flat[entry*WORD_W+:WORD_W];
    end
  endgenerate

  // rake fingers: strongest taps of the span after the first path, one pick every two cycles, the
  // earlier tap on equal power
  reg rake_phase;
  reg [BUF_TAPS-1:0] taken;
  reg [BUF_TAPS-1:0] cand;
  reg [BUF_W-1:0] offset[0:BUF_TAPS-1];
  reg [POW_W-1:0] group_max[0:7];
  reg [BUF_W-1:0] group_off[0:7];
  reg [NPL_TAP_W-1:0] finger_tap[0:NPL_RAKE_N-1];
  reg [WORD_W-1:0] finger_h[0:NPL_RAKE_N-1];
  reg [POW_W-1:0] pick_pow;
  reg [BUF_W-1:0] pick_off;
  reg [BUF_W:0] rake_span;
  integer slot;
  integer grp;
  integer member;
  reg [NPL_TAP_W:0] slot_tap;
  reg [POW_W-1:0] gmax_n[0:7];
  reg [BUF_W-1:0] goff_n[0:7];

  always @(*) begin
    for (slot = 0; slot < BUF_TAPS; slot = slot + 1) begin
      offset[slot] = slot[BUF_W-1:0] - first_tap[BUF_W-1:0];
      slot_tap = {1'b0, first_tap} + {5'd0, offset[slot]};
      cand[slot]   = !taken[slot] && {1'b0, offset[slot]} < rake_span && slot_tap < CIR_TAPS[NPL_TAP_W:0] &&
                     buf_pow[slot] != {POW_W{1'b0}};
    end
    for (grp = 0; grp < 8; grp = grp + 1) begin
      gmax_n[grp] = {POW_W{1'b0}};
      goff_n[grp] = {BUF_W{1'b1}};
      for (member = 0; member < 8; member = member + 1) begin
        if (cand[grp*8+member] && (buf_pow[grp*8+member] > gmax_n[grp] ||
            (buf_pow[grp*8+member] == gmax_n[grp] && offset[grp*8+member] < goff_n[grp]))) begin
          gmax_n[grp] = buf_pow[grp*8+member];
          goff_n[grp] = offset[grp*8+member];
        end
      end
    end
    pick_pow = {POW_W{1'b0}};
    pick_off = {BUF_W{1'b1}};
    for (grp = 0; grp < 8; grp = grp + 1) begin
      if (group_max[grp] > pick_pow || (group_max[grp] == pick_pow && group_off[grp] < pick_off)) begin
        pick_pow = group_max[grp];
        pick_off = group_off[grp];
      end
    end
  end

  always @(posedge clk) begin
    for (grp = 0; grp < 8; grp = grp + 1) begin
      group_max[grp] <= gmax_n[grp];
      group_off[grp] <= goff_n[grp];
    end
  end

  wire [BUF_W-1:0] pick_slot = first_tap[BUF_W-1:0] + pick_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      rake_phase <= 1'b0;
      count <= 5'd0;
      rake_span  <= {(BUF_W + 1) {1'b0}};
      taken      <= {BUF_TAPS{1'b0}};
    end else if (stop) begin
      busy <= 1'b0;
    end else if (go) begin
      busy  <= 1'b1;
      rake_phase <= 1'b0;
      count <= 5'd0;
      rake_span  <= (cfg_rake_win > RAKE_SPAN) ? RAKE_SPAN[BUF_W:0] : {1'b0, cfg_rake_win};
      taken      <= {BUF_TAPS{1'b0}};
    end else if (busy) begin
      rake_phase <= !rake_phase;
      if (rake_phase) begin
        if (count == cfg_rake_n || count == NPL_RAKE_N || pick_pow == {POW_W{1'b0}}) begin
          busy <= 1'b0;
        end else begin
          taken[pick_slot]            <= 1'b1;
          finger_tap[count[3:0]] <= first_tap + {4'd0, pick_off};
          finger_h[count[3:0]]   <= buf_tap[pick_slot];
          count                  <= count + 1'b1;
        end
      end
    end
  end

  generate
    for (entry = 0; entry < NPL_RAKE_N; entry = entry + 1) begin : g_finger
      assign finger_tap_flat[entry*NPL_TAP_W+:NPL_TAP_W] = finger_tap[entry];
      assign finger_h_flat[entry*WORD_W+:WORD_W] = finger_h[entry];
    end
  endgenerate

endmodule
