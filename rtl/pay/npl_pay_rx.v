module npl_pay_rx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        data_mode,
    input  wire        soft_vld,
    input  wire [ 3:0] soft_value,
    input  wire [ 4:0] rd_addr,
    output wire [31:0] rd_data,
    output wire        phr_vld,
    output wire [15:0] phr,
    output wire        phr_ok,
    output wire        done,
    output wire        crc_ok,
    output wire [ 6:0] length,
    output wire        busy
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_pay_regs.vh"

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_PHR = 3'd1;
  localparam [ST_W-1:0] ST_PAY = 3'd2;
  localparam [ST_W-1:0] ST_CRC = 3'd3;
  localparam [ST_W-1:0] ST_END = 3'd4;
  localparam [ST_W-1:0] ST_WAIT = 3'd5;
  localparam STEP_W = NPL_PAY_STEP_W;
  localparam COUNT_W = STEP_W + 1;
  localparam [STEP_W-1:0] PHR_BASE = 11'd1040;
  localparam [STEP_W-1:0] PAY_BASE = 11'd0;
  localparam [STEP_W-1:0] PHR_STEPS = NPL_PAY_PHR_STEPS;
  localparam [STEP_W-1:0] PAY_STEPS_MAX = 8 * NPL_PAY_MAX + 16 + NPL_CONV_TAIL;
  localparam [COUNT_W-1:0] PHR_SOFT = 2 * NPL_PAY_PHR_STEPS;
  localparam WORDS = NPL_RXBUF_WORDS;

  function [15:0] crc_byte;
    input [15:0] crc;
    input [7:0] data;
    integer b;
    reg [15:0] value;
    begin
      value = crc;
      for (b = 0; b < 8; b = b + 1) begin
        value = {value[14:0], 1'b0} ^ ((data[b] ^ value[15]) ? NPL_CRC_POLY : 16'h0000);
      end
      crc_byte = value;
    end
  endfunction

  reg     [   ST_W-1:0] state_q;
  reg                   mode_q;
  reg     [COUNT_W-1:0] soft_count_q;
  reg                   pay_open_q;
  reg     [COUNT_W-1:0] pay_soft_q;
  reg     [       15:0] phr_q;
  reg                   phr_vld_q;
  reg                   phr_known_q;
  reg     [       15:0] crc_rx_q;
  reg     [       15:0] crc_q;
  reg     [        7:0] crc_index_q;
  reg                   done_q;
  reg                   crc_ok_q;
  reg     [       31:0] buf_q         [0:WORDS-1];

  wire                  mode_rise;
  wire                  phr_soft;
  wire                  pay_soft;
  wire                  vit_start;
  wire    [ STEP_W-1:0] vit_base;
  wire    [ STEP_W-1:0] vit_steps;
  wire    [ STEP_W-1:0] pay_steps;
  wire                  vit_soft_vld;
  wire                  vit_out_vld;
  wire                  vit_out_bit;
  wire    [ STEP_W-1:0] vit_out_index;
  wire                  vit_done;
  wire                  vit_busy;
  wire                  vit_clear;
  wire    [ STEP_W-1:0] data_bits;
  wire    [ STEP_W-1:0] crc_offset;
  wire                  phr_good;
  wire    [        7:0] crc_data;
  wire    [        6:0] byte_index;
  wire    [        7:0] pay_bytes;
  integer               w;

  assign mode_rise = data_mode && !mode_q;
  assign phr_good = (phr_q[NPL_PHR_W-1:7] == 9'd0);
  assign pay_steps = {1'b0, phr_q[6:0], 3'b000} + 11'd16 + NPL_CONV_TAIL[STEP_W-1:0];
  assign data_bits = {1'b0, phr_q[6:0], 3'b000};
  assign crc_offset = vit_out_index - data_bits;
  assign pay_bytes = {1'b0, phr_q[6:0]};

  // soft bits: 44 for the phr block, then the payload block starts at once
  assign phr_soft = (state_q == ST_PHR) && soft_vld && (soft_count_q != PHR_SOFT);
  assign pay_soft = pay_open_q && soft_vld && !phr_soft &&
      (!phr_known_q || (pay_soft_q != {pay_steps, 1'b0}));
  assign vit_soft_vld = phr_soft || pay_soft;
  assign vit_start = mode_rise || (phr_soft && (soft_count_q == PHR_SOFT - 1'b1));
  assign vit_base = mode_rise ? PHR_BASE : PAY_BASE;

  // the payload block length is known well before its last trellis step
  assign vit_steps = (state_q == ST_PHR && !pay_open_q) ? PHR_STEPS :
      phr_known_q ? pay_steps : PAY_STEPS_MAX;

  assign vit_clear = clear || (state_q == ST_WAIT) || (state_q == ST_IDLE && !mode_rise);

  npl_pay_vit u_vit (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (vit_clear),
      .blk_start (vit_start),
      .blk_base  (vit_base),
      .blk_steps (vit_steps),
      .soft_vld  (vit_soft_vld),
      .soft_value(soft_value),
      .out_vld   (vit_out_vld),
      .out_bit   (vit_out_bit),
      .out_index (vit_out_index),
      .done      (vit_done),
      .busy      (vit_busy)
  );

  // crc over the phr bytes, then the payload bytes
  assign byte_index = crc_index_q[6:0] - 7'd2;
  assign crc_data = (crc_index_q == 8'd0) ? phr_q[7:0] :
      (crc_index_q == 8'd1) ? phr_q[15:8] :
      buf_q[byte_index[6:2]][8*byte_index[1:0]+:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      mode_q <= 1'b0;
      soft_count_q <= {COUNT_W{1'b0}};
      pay_open_q <= 1'b0;
      pay_soft_q <= {COUNT_W{1'b0}};
      phr_q <= 16'd0;
      phr_vld_q <= 1'b0;
      phr_known_q <= 1'b0;
      crc_rx_q <= 16'd0;
      crc_q <= NPL_CRC_INIT;
      crc_index_q <= 8'd0;
      done_q <= 1'b0;
      crc_ok_q <= 1'b0;
    end else if (clear) begin
      state_q <= ST_IDLE;
      mode_q <= 1'b0;
      pay_open_q <= 1'b0;
      phr_vld_q <= 1'b0;
      phr_known_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      mode_q <= data_mode;
      phr_vld_q <= 1'b0;
      done_q <= 1'b0;
      if (pay_soft) pay_soft_q <= pay_soft_q + 1'b1;

      case (state_q)
        ST_IDLE: begin
          if (mode_rise) begin
            state_q <= ST_PHR;
            soft_count_q <= {COUNT_W{1'b0}};
            pay_open_q <= 1'b0;
            pay_soft_q <= {COUNT_W{1'b0}};
            phr_known_q <= 1'b0;
            phr_q <= 16'd0;
          end
        end

        ST_PHR: begin
          if (!data_mode) state_q <= ST_IDLE;
          if (phr_soft) soft_count_q <= soft_count_q + 1'b1;
          if (vit_start) pay_open_q <= 1'b1;
          if (vit_out_vld && (vit_out_index < NPL_PHR_W)) phr_q[vit_out_index[3:0]] <= vit_out_bit;
          if (vit_done) begin
            phr_vld_q <= 1'b1;
            phr_known_q <= phr_good;
            state_q <= phr_good ? ST_PAY : ST_END;
            crc_ok_q <= 1'b0;
          end
        end

        ST_PAY: begin
          if (!data_mode) state_q <= ST_IDLE;
          if (vit_out_vld && (vit_out_index >= data_bits) && (crc_offset < 16))
            crc_rx_q[4'd15-crc_offset[3:0]] <= vit_out_bit;
          if (vit_done && !pay_open_q) begin
            state_q <= ST_CRC;
            crc_q <= NPL_CRC_INIT;
            crc_index_q <= 8'd0;
          end
          if (pay_soft_q == {pay_steps, 1'b0}) pay_open_q <= 1'b0;
        end

        ST_CRC: begin
          crc_q <= crc_byte(crc_q, crc_data);
          crc_index_q <= crc_index_q + 1'b1;
          if (crc_index_q == pay_bytes + 8'd1) begin
            state_q  <= ST_END;
            crc_ok_q <= (crc_byte(crc_q, crc_data) == crc_rx_q);
          end
        end

        ST_END: begin
          done_q  <= 1'b1;
          state_q <= ST_WAIT;
        end

        default: begin
          pay_open_q <= 1'b0;
          if (!data_mode) state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // received bytes, cleared when a frame starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < WORDS; w = w + 1) buf_q[w] <= 32'd0;
    end else if (mode_rise && !clear) begin
      for (w = 0; w < WORDS; w = w + 1) buf_q[w] <= 32'd0;
    end else if ((state_q == ST_PAY) && vit_out_vld && (vit_out_index < data_bits)) begin
      buf_q[vit_out_index[9:5]][vit_out_index[4:0]] <= vit_out_bit;
    end
  end

  assign rd_data = buf_q[rd_addr];
  assign phr_vld = phr_vld_q;
  assign phr = phr_q;
  assign phr_ok = phr_known_q;
  assign done = done_q;
  assign crc_ok = crc_ok_q;
  assign length = phr_q[6:0];
  assign busy = (state_q != ST_IDLE) || vit_busy;

endmodule
