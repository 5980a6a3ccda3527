module npl_pay_enc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        start,
    input  wire [ 6:0] length,
    input  wire        pop,
    input  wire [31:0] txbuf_rdata,
    output wire [ 4:0] txbuf_addr,
    output wire        rdy,
    output wire        coded_bit,
    output wire        last,
    output wire        busy
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_pay_regs.vh"

  localparam SEG_W = 3;
  localparam [SEG_W-1:0] SEG_IDLE = 3'd0;
  localparam [SEG_W-1:0] SEG_PHR = 3'd1;
  localparam [SEG_W-1:0] SEG_PHR_TAIL = 3'd2;
  localparam [SEG_W-1:0] SEG_DATA = 3'd3;
  localparam [SEG_W-1:0] SEG_CRC = 3'd4;
  localparam [SEG_W-1:0] SEG_TAIL = 3'd5;
  localparam COUNT_W = 10;
  localparam [COUNT_W-1:0] PHR_LAST = NPL_PHR_W - 1;
  localparam [COUNT_W-1:0] TAIL_LAST = NPL_CONV_TAIL - 1;
  localparam [COUNT_W-1:0] CRC_LAST = 15;

  reg  [  SEG_W-1:0] seg_q;
  reg  [COUNT_W-1:0] count_q;
  reg  [        6:0] length_q;
  reg  [        5:0] shift_q;
  reg  [       15:0] crc_q;
  reg                half_q;

  wire [        6:0] window;
  wire               in_bit;
  wire               data_bit;
  wire               phr_bit;
  wire               crc_feed;
  wire               step;
  wire               seg_end;
  wire [COUNT_W-1:0] data_last;
  wire [       15:0] crc_next;

  // input bit of the current trellis step
  assign txbuf_addr = count_q[9:5];
  assign data_bit = txbuf_rdata[count_q[4:0]];
  assign phr_bit = (count_q < 7) ? length_q[count_q[2:0]] : 1'b0;

  assign in_bit = (seg_q == SEG_PHR) ? phr_bit :
      (seg_q == SEG_DATA) ? data_bit :
      (seg_q == SEG_CRC) ? crc_q[15] : 1'b0;

  // coded pair, g0 first
  assign window = {in_bit, shift_q};
  assign coded_bit = half_q ? ^(window & NPL_CONV_G1) : ^(window & NPL_CONV_G0);

  assign rdy = (seg_q != SEG_IDLE);
  assign busy = rdy;
  assign last = (seg_q == SEG_TAIL) && (count_q == TAIL_LAST) && half_q;
  assign step = pop && rdy && half_q;

  // crc over the phr and payload bits, shifted out msb first afterwards
  assign crc_feed = in_bit ^ crc_q[15];
  assign crc_next = {crc_q[14:0], 1'b0} ^ (crc_feed ? NPL_CRC_POLY : 16'h0000);

  assign data_last = {length_q, 3'b000} - 1'b1;
  assign seg_end = (seg_q == SEG_PHR) ? (count_q == PHR_LAST) :
      (seg_q == SEG_DATA) ? (count_q == data_last) :
      (seg_q == SEG_CRC) ? (count_q == CRC_LAST) : (count_q == TAIL_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_q <= SEG_IDLE;
      count_q <= {COUNT_W{1'b0}};
      length_q <= 7'd0;
      shift_q <= 6'd0;
      crc_q <= NPL_CRC_INIT;
      half_q <= 1'b0;
    end else if (clear) begin
      seg_q   <= SEG_IDLE;
      count_q <= {COUNT_W{1'b0}};
      shift_q <= 6'd0;
      crc_q   <= NPL_CRC_INIT;
      half_q  <= 1'b0;
    end else if (start) begin
      seg_q <= SEG_PHR;
      count_q <= {COUNT_W{1'b0}};
      length_q <= length;
      shift_q <= 6'd0;
      crc_q <= NPL_CRC_INIT;
      half_q <= 1'b0;
    end else if (pop && rdy) begin
      half_q <= !half_q;
      if (step) begin
        shift_q <= window[6:1];
        if ((seg_q == SEG_PHR) || (seg_q == SEG_DATA)) crc_q <= crc_next;
        else if (seg_q == SEG_CRC) crc_q <= {crc_q[14:0], 1'b0};
        count_q <= seg_end ? {COUNT_W{1'b0}} : count_q + 1'b1;
        if (seg_end) begin
          case (seg_q)
            SEG_PHR: seg_q <= SEG_PHR_TAIL;
            SEG_PHR_TAIL: seg_q <= (length_q == 7'd0) ? SEG_CRC : SEG_DATA;
            SEG_DATA: seg_q <= SEG_CRC;
            SEG_CRC: seg_q <= SEG_TAIL;
            default: seg_q <= SEG_IDLE;
          endcase
        end
      end
    end
  end

endmodule
