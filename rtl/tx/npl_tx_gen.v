module npl_tx_gen (
    clk,
    rst_n,
    clear,
    start,
    lead_half,
    slot_last,
    code_shift,
    n_pre,
    prefix_last,
    n_sts,
    code_tbl,
    sfd_tbl,
    sts_tx_rdy,
    sts_tx_pol,
    pay_tx_rdy,
    pay_tx_bit,
    pay_tx_last,
    tx_sts_rd,
    tx_pay_rd,
    gen_chip,
    gen_mask,
    gen_last,
    sts_underrun,
    pay_underrun
);

  parameter STS_PULSES = 127;

  `include "npl_defs.vh"
  `include "npl_regs.vh"

  localparam SLOT_W = 8;
  localparam SYMBOL_W = 9;
  localparam PULSE_W = 7;
  localparam CHIPS_W = NPL_LANES * NPL_TERN_W;
  localparam CODE_SLOTS = 1 << SLOT_W;

  localparam [2:0] SEC_IDLE = 3'd0;
  localparam [2:0] SEC_PRE = 3'd1;
  localparam [2:0] SEC_STS = 3'd2;
  localparam [2:0] SEC_GAP = 3'd3;
  localparam [2:0] SEC_DATA = 3'd4;

  localparam STS_PULSE_LAST = STS_PULSES - 1;
  localparam [PULSE_W-1:0] PULSE_LAST = STS_PULSE_LAST[PULSE_W-1:0];
  localparam [3:0] DATA_LAST = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire lead_half;
  input wire [SLOT_W-1:0] slot_last;
  input wire [1:0] code_shift;
  input wire [NPL_FRM_NPRE_W-1:0] n_pre;
  input wire [SYMBOL_W-1:0] prefix_last;
  input wire [NPL_FRM_NSTS_W-1:0] n_sts;
  input wire [NPL_CODE_MAX*NPL_TERN_W-1:0] code_tbl;
  input wire [NPL_SFD_MAX*NPL_TERN_W-1:0] sfd_tbl;
  input wire sts_tx_rdy;
  input wire sts_tx_pol;
  input wire pay_tx_rdy;
  input wire pay_tx_bit;
  input wire pay_tx_last;
  output wire tx_sts_rd;
  output wire tx_pay_rd;
  output reg [CHIPS_W-1:0] gen_chip;
  output reg [NPL_LANES-1:0] gen_mask;
  output reg gen_last;
  output reg sts_underrun;
  output reg pay_underrun;

  function [1:0] ternary_mul;
    input [1:0] a;
    input [1:0] b;
    begin
      if (a == NPL_TERN_ZERO || b == NPL_TERN_ZERO) ternary_mul = NPL_TERN_ZERO;
      else if (a == b) ternary_mul = NPL_TERN_POS;
      else ternary_mul = NPL_TERN_NEG;
    end
  endfunction

  function [1:0] polarity;
    input negative;
    begin
      polarity = negative ? NPL_TERN_NEG : NPL_TERN_POS;
    end
  endfunction

  // one 4-chip slot of preamble or sfd, nonzero only on its first chip
  function [1:0] prefix_chip;
    input [SLOT_W-1:0] slot;
    input [SYMBOL_W-1:0] symbol;
    input [1:0] shift;
    input [NPL_FRM_NPRE_W-1:0] pre_count;
    input [CODE_SLOTS*NPL_TERN_W-1:0] codes;
    input [NPL_SFD_MAX*NPL_TERN_W-1:0] pattern;
    reg [SLOT_W-1:0] index;
    reg [SLOT_W-1:0] spacing_mask;
    reg [3:0] sfd_index;
    reg [1:0] code;
    begin
      index = slot >> shift;
      spacing_mask = ({{(SLOT_W - 1) {1'b0}}, 1'b1} << shift) - 1'b1;
      code = codes[NPL_TERN_W*index+:NPL_TERN_W];
      sfd_index = symbol[3:0] - pre_count[3:0];
      if ((slot & spacing_mask) != 0) prefix_chip = NPL_TERN_ZERO;
      else if (symbol < {1'b0, pre_count}) prefix_chip = code;
      else prefix_chip = ternary_mul(code, pattern[NPL_TERN_W*sfd_index+:NPL_TERN_W]);
    end
  endfunction

  reg [2:0] section_q;
  reg [SLOT_W-1:0] slot_q;
  reg [SYMBOL_W-1:0] symbol_q;
  reg first_q;
  reg [PULSE_W-1:0] pulse_q;
  reg [NPL_FRM_NSTS_W-1:0] sts_symbol_q;
  reg [3:0] data_cycle_q;
  reg data_bit_q;
  reg data_last_q;

  wire [CODE_SLOTS*NPL_TERN_W-1:0] codes = {
    {((CODE_SLOTS - NPL_CODE_MAX) * NPL_TERN_W) {1'b0}}, code_tbl
  };

  // slot pair of the cycle
  wire wrap_a = (slot_q == slot_last);
  wire [SLOT_W-1:0] slot_b = first_q ? slot_q : (wrap_a ? {SLOT_W{1'b0}} : slot_q + 1'b1);
  wire [SYMBOL_W-1:0] symbol_b = (wrap_a && !first_q) ? symbol_q + 1'b1 : symbol_q;
  wire wrap_b = (slot_b == slot_last);
  wire prefix_end = wrap_b && (symbol_b == prefix_last);
  wire [SLOT_W-1:0] slot_next = wrap_b ? {SLOT_W{1'b0}} : slot_b + 1'b1;
  wire [SYMBOL_W-1:0] symbol_next = wrap_b ? symbol_b + 1'b1 : symbol_b;

  wire [1:0] chip_a = first_q ? NPL_TERN_ZERO : prefix_chip(
      slot_q, symbol_q, code_shift, n_pre, codes, sfd_tbl
  );
  wire [1:0] chip_b = prefix_chip(slot_b, symbol_b, code_shift, n_pre, codes, sfd_tbl);

  // sts, gap and data counters
  wire pulse_wrap = (pulse_q == PULSE_LAST);
  wire sts_end = pulse_wrap && (sts_symbol_q == n_sts - 1'b1);
  wire data_first = (data_cycle_q == 4'd0);
  wire data_bit = data_first ? pay_tx_bit : data_bit_q;
  wire data_last = data_first ? pay_tx_last : data_last_q;
  wire data_end = (data_cycle_q == DATA_LAST) && data_last;

  wire sts_missing = (section_q == SEC_STS) && !sts_tx_rdy;
  wire pay_missing = (section_q == SEC_DATA) && data_first && !pay_tx_rdy;

  assign tx_sts_rd = (section_q == SEC_STS) && sts_tx_rdy;
  assign tx_pay_rd = (section_q == SEC_DATA) && data_first && pay_tx_rdy;

  // section sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      section_q <= SEC_IDLE;
      slot_q <= {SLOT_W{1'b0}};
      symbol_q <= {SYMBOL_W{1'b0}};
      first_q <= 1'b0;
      pulse_q <= {PULSE_W{1'b0}};
      sts_symbol_q <= {NPL_FRM_NSTS_W{1'b0}};
      data_cycle_q <= 4'd0;
      data_bit_q <= 1'b0;
      data_last_q <= 1'b0;
    end else if (clear) begin
      section_q <= SEC_IDLE;
      first_q   <= 1'b0;
    end else begin
      case (section_q)
        SEC_IDLE: begin
          if (start) begin
            section_q <= SEC_PRE;
            slot_q <= {SLOT_W{1'b0}};
            symbol_q <= {SYMBOL_W{1'b0}};
            first_q <= lead_half;
          end
        end

        SEC_PRE: begin
          slot_q <= slot_next;
          symbol_q <= symbol_next;
          first_q <= 1'b0;
          pulse_q <= {PULSE_W{1'b0}};
          sts_symbol_q <= {NPL_FRM_NSTS_W{1'b0}};
          if (prefix_end) section_q <= (n_sts == 0) ? SEC_GAP : SEC_STS;
        end

        SEC_STS: begin
          if (sts_missing) begin
            section_q <= SEC_IDLE;
          end else begin
            pulse_q <= pulse_wrap ? {PULSE_W{1'b0}} : pulse_q + 1'b1;
            if (pulse_wrap) sts_symbol_q <= sts_symbol_q + 1'b1;
            if (sts_end) section_q <= SEC_GAP;
          end
        end

        SEC_GAP: begin
          pulse_q <= pulse_wrap ? {PULSE_W{1'b0}} : pulse_q + 1'b1;
          data_cycle_q <= 4'd0;
          if (pulse_wrap) section_q <= SEC_DATA;
        end

        SEC_DATA: begin
          if (pay_missing) begin
            section_q <= SEC_IDLE;
          end else begin
            data_cycle_q <= data_cycle_q + 1'b1;
            data_bit_q   <= data_bit;
            data_last_q  <= data_last;
            if (data_end) section_q <= SEC_IDLE;
          end
        end

        default: section_q <= SEC_IDLE;
      endcase
    end
  end

  // chips of the cycle, lanes 0 and 4 only
  reg [1:0] lane0_chip;
  reg [1:0] lane4_chip;
  reg [NPL_LANES-1:0] lane_mask;
  reg frame_last;

  always @(*) begin
    lane0_chip = NPL_TERN_ZERO;
    lane4_chip = NPL_TERN_ZERO;
    lane_mask  = {NPL_LANES{1'b1}};
    frame_last = 1'b0;
    case (section_q)
      SEC_PRE: begin
        lane0_chip = chip_a;
        lane4_chip = chip_b;
        if (first_q) lane_mask = 8'hF0;
      end
      SEC_STS: begin
        if (sts_tx_rdy) lane0_chip = polarity(sts_tx_pol);
        frame_last = sts_missing;
      end
      SEC_GAP: lane0_chip = NPL_TERN_ZERO;
      SEC_DATA: begin
        if (!pay_missing) lane0_chip = polarity(NPL_DATA_PATTERN[data_cycle_q] ^ data_bit);
        frame_last = pay_missing || data_end;
      end
      default: lane_mask = {NPL_LANES{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_chip <= {CHIPS_W{1'b0}};
      gen_mask <= {NPL_LANES{1'b0}};
      gen_last <= 1'b0;
      sts_underrun <= 1'b0;
      pay_underrun <= 1'b0;
    end else if (clear) begin
      gen_chip <= {CHIPS_W{1'b0}};
      gen_mask <= {NPL_LANES{1'b0}};
      gen_last <= 1'b0;
      sts_underrun <= 1'b0;
      pay_underrun <= 1'b0;
    end else begin
      gen_chip <= {6'd0, lane4_chip, 6'd0, lane0_chip};
      gen_mask <= lane_mask;
      gen_last <= frame_last;
      sts_underrun <= sts_missing;
      pay_underrun <= pay_missing;
    end
  end

endmodule
