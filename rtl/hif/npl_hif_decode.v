module npl_hif_decode #(
    parameter SESSIONS = 8,
    parameter CIR_TAPS = 1016
) (
    input  wire [15:2] addr,
    output reg  [ 3:0] region,
    output reg  [ 3:0] unit,
    output reg  [ 4:0] word,
    output reg  [ 2:0] sess,
    output reg         bank,
    output reg  [ 9:0] tap
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_hif_map.vh"

  localparam [3:0] SESS_LIMIT = SESSIONS[3:0];
  localparam [10:0] TAP_LIMIT = CIR_TAPS[10:0];

  always @* begin
    region = NPL_HIF_R_NONE;
    unit = 4'd0;
    word = {2'b00, addr[4:2]};
    sess = addr[7:5];
    bank = addr[12];
    tap = addr[11:2];

    case (addr[15:12])
      4'h0: begin
        case (addr[11:8])
          // global registers
          4'h0: begin
            word = {1'b0, addr[5:2]};
            if (addr[7:2] < NPL_HIF_GLOBAL_WORDS) region = NPL_HIF_R_GLOBAL;
          end

          // unit blocks, 0x40 bytes each from 0x0100
          4'h1, 4'h2, 4'h3: begin
            unit = addr[9:6] - 4'd4;
            if (!addr[5]) begin
              region = NPL_HIF_R_UCFG;
            end else if (!addr[4]) begin
              region = NPL_HIF_R_USTAT;
              word   = {3'b000, addr[3:2]};
            end
          end

          4'h4: begin
            if ({1'b0, addr[7:5]} < SESS_LIMIT) region = NPL_HIF_R_SESS;
          end

          4'h6: begin
            word = {3'b000, addr[3:2]};
            if (addr[7:4] == 4'h0) region = NPL_HIF_R_KEY;
          end

          4'h8: begin
            word = addr[6:2];
            if (!addr[7]) region = NPL_HIF_R_TXBUF;
          end

          // code, sfd and sts map tables
          4'hC: begin
            if (addr[7:5] == 3'b000) begin
              region = NPL_HIF_R_CODE;
            end else if (addr[7:2] == 6'b010000) begin
              region = NPL_HIF_R_SFD;
            end else if (addr[7]) begin
              word = addr[6:2];
              if (addr[6:2] < NPL_HIF_STS_MAP_WORDS) region = NPL_HIF_R_STS_MAP;
            end
          end

          default: region = NPL_HIF_R_NONE;
        endcase
      end

      4'h4, 4'h5: begin
        if ({1'b0, addr[11:2]} < TAP_LIMIT) region = NPL_HIF_R_CIR;
      end

      default: region = NPL_HIF_R_NONE;
    endcase
  end

endmodule
