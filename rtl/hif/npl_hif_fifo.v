module npl_hif_fifo (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        push,
    input  wire [31:0] push_data,
    input  wire        rsv,
    input  wire [ 7:0] rsv_words,
    input  wire        rel,
    input  wire [ 7:0] rel_words,
    input  wire        head_req,
    input  wire        pop,
    output wire        head_ok,
    output wire [31:0] head_data,
    output wire [ 9:0] used,
    output wire [ 9:0] free,
    output wire        empty,
    output reg         record_done
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_rec.vh"

  // Words are stored two to a row of a 256 x 64 RAM. Rows are written at most every
  // other cycle, which leaves the port free for the head read in the setup cycle of
  // every FIFO_DATA access, so a pop never waits.
  localparam PTR_W = NPL_FIFO_LEVEL_W;
  localparam ROW_W = PTR_W - 2;
  localparam [PTR_W:0] DEPTH = NPL_FIFO_DEPTH;

  reg  [PTR_W-1:0] tail;
  reg  [PTR_W-1:0] head;
  reg  [     31:0] lane0_word;
  reg  [     63:0] row_data;
  reg              row_vld;
  reg  [PTR_W-2:0] row_ptr;
  reg  [  PTR_W:0] rsv_count;
  reg  [      7:0] rec_left;

  reg              head_ok_q;
  reg              head_ram_q;
  reg              head_lane_q;
  reg  [     31:0] head_word_q;

  wire [     63:0] ram_rdata;

  // occupancy
  wire [PTR_W-1:0] used_count = tail - head;
  wire             full = {1'b0, used_count} == DEPTH;
  wire             nonempty = tail != head;
  wire             push_ok = push && !full;
  wire             row_done = push_ok && tail[0];

  // location of the head word
  wire             head_in_row = row_vld && (head[PTR_W-1:1] == row_ptr);
  wire             head_in_lane0 = tail[0] && (head[PTR_W-1:1] == tail[PTR_W-1:1]);
  wire             head_in_ram = nonempty && !head_in_row && !head_in_lane0;

  // one access a cycle, the head read first
  wire             ram_read = head_req && head_in_ram;
  wire             ram_write = row_vld && !ram_read;

  npl_ram_sp #(
      .DEPTH (1 << ROW_W),
      .WIDTH (64),
      .MASK_W(1),
      .REQ_W (2)
  ) u_ram (
      .clk  (clk),
      .req  ({ram_write, ram_read}),
      .en   (ram_read || ram_write),
      .we   (ram_write),
      .addr (ram_write ? row_ptr[ROW_W-1:0] : head[PTR_W-2:1]),
      .wdata(row_data),
      .wmask(1'b1),
      .rdata(ram_rdata)
  );

  // push side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= {PTR_W{1'b0}};
      lane0_word <= 32'd0;
      row_data <= 64'd0;
      row_vld <= 1'b0;
      row_ptr <= {(PTR_W - 1) {1'b0}};
    end else begin
      if (push_ok) tail <= tail + 1'b1;
      if (push_ok && !tail[0]) lane0_word <= push_data;

      if (row_done) begin
        row_data <= {push_data, lane0_word};
        row_ptr  <= tail[PTR_W-1:1];
        row_vld  <= 1'b1;
      end else if (ram_write) begin
        row_vld <= 1'b0;
      end
    end
  end

  // head word, fetched in the setup cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {PTR_W{1'b0}};
      head_ok_q <= 1'b0;
      head_ram_q <= 1'b0;
      head_lane_q <= 1'b0;
      head_word_q <= 32'd0;
    end else begin
      if (pop && head_ok_q) head <= head + 1'b1;

      if (head_req) begin
        head_ok_q   <= nonempty || push_ok;
        head_ram_q  <= head_in_ram;
        head_lane_q <= head[0];
        if (!nonempty) head_word_q <= push_data;
        else if (head_in_row) head_word_q <= head[0] ? row_data[63:32] : row_data[31:0];
        else head_word_q <= lane0_word;
      end else if (pop) begin
        head_ok_q <= 1'b0;
      end
    end
  end

  assign head_ok   = head_ok_q;
  assign head_data = !head_ram_q ? head_word_q : head_lane_q ? ram_rdata[63:32] : ram_rdata[31:0];

  // A push uses one reserved word and a release returns what is left. A release of
  // more words than are left clears the reservation, so a controller that releases
  // its whole reservation after the record gets the same count.
  wire [PTR_W:0] rsv_add = rsv ? {{(PTR_W - 7) {1'b0}}, rsv_words} : {(PTR_W + 1) {1'b0}};
  wire [PTR_W:0] rsv_sub = (rel ? {{(PTR_W - 7) {1'b0}}, rel_words} : {(PTR_W + 1) {1'b0}})
                         + {{PTR_W{1'b0}}, push_ok && (rsv_count != 0)};
  wire [PTR_W+1:0] rsv_sum = {1'b0, rsv_count} + {1'b0, rsv_add};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_count <= {(PTR_W + 1) {1'b0}};
    end else if (rsv_sum >= {1'b0, rsv_sub}) begin
      rsv_count <= rsv_sum[PTR_W:0] - rsv_sub;
    end else begin
      rsv_count <= {(PTR_W + 1) {1'b0}};
    end
  end

  wire [PTR_W+1:0] taken = {2'b00, used_count} + {1'b0, rsv_count};
  wire [PTR_W-1:0] room = DEPTH[PTR_W-1:0] - taken[PTR_W-1:0];

  assign used  = used_count;
  assign free  = taken >= {1'b0, DEPTH} ? {PTR_W{1'b0}} : room;
  assign empty = !nonempty;

  // record boundaries from the header lengths
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_left <= 8'd0;
      record_done <= 1'b0;
    end else begin
      record_done <= 1'b0;
      if (push_ok) begin
        if (rec_left == 8'd0) begin
          rec_left <= push_data[NPL_REC_LEN_LSB+:NPL_REC_LEN_W];
          record_done <= push_data[NPL_REC_LEN_LSB+:NPL_REC_LEN_W] == 8'd0;
        end else begin
          rec_left <= rec_left - 1'b1;
          record_done <= rec_left == 8'd1;
        end
      end
    end
  end

endmodule
