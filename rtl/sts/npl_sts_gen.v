module npl_sts_gen (
    clk,
    rst_n,
    flush,
    arm,
    arm_tx,
    arm_sess,
    arm_ctr,
    n_sts,
    sts_map,
    sfd_phase,
    tx_sts_rd,
    acq_coef_take,
    key_sts_gnt,
    key_sts_vld,
    key_sts_blk,
    key_sts_tag,
    key_sts_err,
    sts_tx_rdy,
    sts_tx_pol,
    sts_tx_primed,
    sts_coef_vld,
    sts_coef,
    sts_key_req,
    sts_key_sess,
    sts_key_ctr,
    sts_key_tag,
    busy,
    dir_tx,
    seq,
    key_error,
    coef_late,
    stale
);

  parameter STS_PULSES = 127;

  `include "npl_defs.vh"
  `include "npl_regs.vh"

  localparam PULSE_W = 7;
  localparam BIT_W = 7;
  localparam BLOCKS_W = 8;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = 3;
  localparam TOTAL_W = NPL_FRM_NSTS_W + PULSE_W;

  localparam STS_PULSE_LAST = STS_PULSES - 1;
  localparam [PULSE_W-1:0] PULSE_LAST = STS_PULSE_LAST[PULSE_W-1:0];
  localparam [TOTAL_W-1:0] PULSES = STS_PULSES[TOTAL_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire arm;
  input wire arm_tx;
  input wire [NPL_SESS_W-1:0] arm_sess;
  input wire [NPL_CTR_W-1:0] arm_ctr;
  input wire [NPL_FRM_NSTS_W-1:0] n_sts;
  input wire [NPL_STS_MAP_N*NPL_STS_MAP_W-1:0] sts_map;
  input wire [NPL_PH_W-1:0] sfd_phase;
  input wire tx_sts_rd;
  input wire acq_coef_take;
  input wire key_sts_gnt;
  input wire key_sts_vld;
  input wire [NPL_AES_W-1:0] key_sts_blk;
  input wire [NPL_TAG_W-1:0] key_sts_tag;
  input wire key_sts_err;
  output wire sts_tx_rdy;
  output wire sts_tx_pol;
  output wire sts_tx_primed;
  output reg sts_coef_vld;
  output reg [NPL_STS_PULSES_MAX-1:0] sts_coef;
  output reg sts_key_req;
  output reg [NPL_SESS_W-1:0] sts_key_sess;
  output reg [NPL_CTR_W-1:0] sts_key_ctr;
  output wire [NPL_TAG_W-1:0] sts_key_tag;
  output reg busy;
  output reg dir_tx;
  output reg seq;
  output reg key_error;
  output reg coef_late;
  output reg stale;

  reg seq_used_q;
  reg [1:0] inflight_q;
  reg [1:0] owed0_q;
  reg [1:0] owed1_q;
  reg wait_q;
  reg flush_q;
  reg [BLOCKS_W-1:0] blocks_left_q;
  reg [NPL_FRM_NSTS_W-1:0] n_sts_q;
  reg [NPL_AES_W-1:0] block0_q;
  reg [NPL_AES_W-1:0] block1_q;
  reg [1:0] block_vld_q;
  reg rd_q;
  reg wr_q;
  reg [BIT_W-1:0] bit_q;
  reg [NPL_STS_MAP_W-1:0] map0_q;
  reg [NPL_STS_MAP_W-1:0] map1_q;
  reg [PULSE_W-1:0] pulse_q;
  reg [NPL_FRM_NSTS_W-1:0] symbol_q;
  reg [NPL_FRM_NSTS_W-1:0] taken_q;
  reg gen_done_q;
  reg [FIFO_DEPTH-1:0] fifo_q;
  reg [FIFO_COUNT_W-1:0] fifo_count_q;
  reg [NPL_PH_W-1:0] phase_q;

  // arm and flush
  wire restart = arm && busy;
  wire stop = flush || restart;
  wire [TOTAL_W-1:0] total_pulses = n_sts * PULSES;
  wire [BLOCKS_W-1:0] arm_blocks = {1'b0, total_pulses[TOTAL_W-1:BIT_W]} +
      {{(BLOCKS_W - 1) {1'b0}}, |total_pulses[BIT_W-1:0]};

  // key port
  wire [NPL_TAG_W-1:0] tag_now = {NPL_CLIENT_STS, seq};
  wire granted = sts_key_req && key_sts_gnt;
  wire answer = key_sts_vld || key_sts_err;
  wire response = answer && (key_sts_tag == tag_now) && !wait_q && (inflight_q != 2'd0);
  wire response_ok = response && key_sts_vld && !key_sts_err;
  wire response_err = response && key_sts_err;
  wire [2:0] pending = {2'b0, block_vld_q[0]} + {2'b0, block_vld_q[1]} + {1'b0, inflight_q} +
      {2'b0, sts_key_req};
  wire request_now = busy && !sts_key_req && !wait_q && (blocks_left_q != 0) && (pending < 3'd2);
  wire error_end = response_err;

  // a held flush flips the bit once
  wire flip = (flush && !flush_q) || (!flush && (stop || error_end) && (seq_used_q || granted));

  // answers owed under each sequence bit; a flush empties the key unit's STS port
  wire [1:0] owed0_next = flush ? 2'd0 : owed0_q + {1'b0, granted && !seq} -
      {1'b0, answer && !key_sts_tag[0] && (owed0_q != 2'd0)};
  wire [1:0] owed1_next = flush ? 2'd0 : owed1_q + {1'b0, granted && seq} -
      {1'b0, answer && key_sts_tag[0] && (owed1_q != 2'd0)};
  wire owed_new = seq ? (owed0_next != 2'd0) : (owed1_next != 2'd0);
  wire owed_now = seq ? (owed1_next != 2'd0) : (owed0_next != 2'd0);

  assign sts_key_tag = tag_now;

  // pulse generator, two pulses a cycle
  wire second = (pulse_q != PULSE_LAST);
  wire crossing = second && (bit_q == {BIT_W{1'b1}});
  wire have_block = block_vld_q[rd_q] && (!crossing || block_vld_q[~rd_q]);
  wire sink_ready = dir_tx ? (fifo_count_q <= 3'd2) : !sts_coef_vld;
  wire step = busy && !gen_done_q && have_block && sink_ready;
  wire [NPL_AES_W-1:0] block_first = rd_q ? block1_q : block0_q;
  wire [NPL_AES_W-1:0] block_second = (rd_q ^ crossing) ? block1_q : block0_q;
  wire pol0 = block_first[~map0_q];
  wire pol1 = block_second[~map1_q];
  wire [BIT_W:0] bit_sum = {1'b0, bit_q} + (second ? 8'd2 : 8'd1);
  wire block_used = step && bit_sum[BIT_W];
  wire symbol_end = (pulse_q == PULSE_LAST) || (pulse_q + 1'b1 == PULSE_LAST);
  wire last_step = step && symbol_end && (symbol_q == n_sts_q - 1'b1);

  wire [BIT_W-1:0] bit_next = stop || arm ? {BIT_W{1'b0}} : (step ? bit_sum[BIT_W-1:0] : bit_q);
  wire [BIT_W-1:0] bit_after = bit_next + 1'b1;

  // transmit fifo
  wire pop = tx_sts_rd && (fifo_count_q != 0);
  wire [FIFO_DEPTH-1:0] fifo_popped = pop ? {1'b0, fifo_q[FIFO_DEPTH-1:1]} : fifo_q;
  wire [FIFO_COUNT_W-1:0] fifo_base = fifo_count_q - {2'b0, pop};
  wire push = step && dir_tx;
  wire [FIFO_COUNT_W-1:0] fifo_count_next = fifo_base + {2'b0, push} + {2'b0, push && second};

  assign sts_tx_rdy = (fifo_count_q != 0);

  // every block of the frame held, or the two that start it
  assign sts_tx_primed = busy && dir_tx && !sts_key_req && (inflight_q == 2'd0) &&
      ((blocks_left_q == 0) || (block_vld_q == 2'b11));
  assign sts_tx_pol = fifo_q[0];

  wire take = acq_coef_take && sts_coef_vld;
  wire tx_finished = dir_tx && gen_done_q && (fifo_count_next == 0);
  wire rx_finished = !dir_tx && take && (taken_q + 1'b1 == n_sts_q);
  wire phase_enter_sts = (sfd_phase == NPL_PH_STS) && (phase_q != NPL_PH_STS);

  reg [FIFO_DEPTH-1:0] fifo_next;

  always @(*) begin
    fifo_next = fifo_popped;
    if (push) begin
      fifo_next[fifo_base[1:0]] = pol0;
      if (second) fifo_next[fifo_base[1:0]+2'd1] = pol1;
    end
  end

  // key requests and responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq <= 1'b0;
      seq_used_q <= 1'b0;
      inflight_q <= 2'd0;
      owed0_q <= 2'd0;
      owed1_q <= 2'd0;
      wait_q <= 1'b0;
      flush_q <= 1'b0;
      sts_key_req <= 1'b0;
      sts_key_sess <= {NPL_SESS_W{1'b0}};
      sts_key_ctr <= {NPL_CTR_W{1'b0}};
      blocks_left_q <= {BLOCKS_W{1'b0}};
      key_error <= 1'b0;
      stale <= 1'b0;
    end else begin
      flush_q <= flush;
      // an answer in the arm cycle belongs to the frame before
      key_error <= response_err && !arm;
      stale <= answer && !response;

      owed0_q <= owed0_next;
      owed1_q <= owed1_next;

      // send nothing under a new sequence bit until every answer still owed under it is back
      if (granted) seq_used_q <= 1'b1;
      if (flip) begin
        seq <= ~seq;
        seq_used_q <= 1'b0;
        wait_q <= owed_new;
      end else if (!owed_now) begin
        wait_q <= 1'b0;
      end
      if (stop || error_end) begin
        sts_key_req <= 1'b0;
        inflight_q <= 2'd0;
        blocks_left_q <= {BLOCKS_W{1'b0}};
      end

      if (!stop && !error_end) begin
        if (granted) begin
          sts_key_req   <= 1'b0;
          sts_key_ctr   <= sts_key_ctr + 1'b1;
          blocks_left_q <= blocks_left_q - 1'b1;
        end else if (request_now) begin
          sts_key_req <= 1'b1;
        end
        inflight_q <= inflight_q + {1'b0, granted} - {1'b0, response};
      end

      if (arm) begin
        sts_key_sess  <= arm_sess;
        sts_key_ctr   <= arm_ctr;
        blocks_left_q <= arm_blocks;
      end
    end
  end

  // block buffer and generator state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      dir_tx <= 1'b0;
      n_sts_q <= {NPL_FRM_NSTS_W{1'b0}};
      block0_q <= {NPL_AES_W{1'b0}};
      block1_q <= {NPL_AES_W{1'b0}};
      block_vld_q <= 2'b00;
      rd_q <= 1'b0;
      wr_q <= 1'b0;
      bit_q <= {BIT_W{1'b0}};
      map0_q <= {NPL_STS_MAP_W{1'b0}};
      map1_q <= {NPL_STS_MAP_W{1'b0}};
      pulse_q <= {PULSE_W{1'b0}};
      symbol_q <= {NPL_FRM_NSTS_W{1'b0}};
      taken_q <= {NPL_FRM_NSTS_W{1'b0}};
      gen_done_q <= 1'b0;
      fifo_q <= {FIFO_DEPTH{1'b0}};
      fifo_count_q <= {FIFO_COUNT_W{1'b0}};
      sts_coef_vld <= 1'b0;
      sts_coef <= {NPL_STS_PULSES_MAX{1'b0}};
      phase_q <= NPL_PH_IDLE;
      coef_late <= 1'b0;
    end else begin
      phase_q <= sfd_phase;
      map0_q <= sts_map[NPL_STS_MAP_W*bit_next+:NPL_STS_MAP_W];
      map1_q <= sts_map[NPL_STS_MAP_W*bit_after+:NPL_STS_MAP_W];
      bit_q <= bit_next;
      // a take after a flush or a key error belongs to an operation that is ending
      coef_late <= (acq_coef_take && busy && !sts_coef_vld) ||
          (phase_enter_sts && busy && !dir_tx && !sts_coef_vld);

      if (stop || error_end) begin
        busy <= 1'b0;
        block_vld_q <= 2'b00;
        rd_q <= 1'b0;
        wr_q <= 1'b0;
        gen_done_q <= 1'b0;
        fifo_count_q <= {FIFO_COUNT_W{1'b0}};
        sts_coef_vld <= 1'b0;
      end else begin
        if (response_ok) begin
          if (wr_q) block1_q <= key_sts_blk;
          else block0_q <= key_sts_blk;
          wr_q <= ~wr_q;
        end
        block_vld_q <= (block_vld_q | ({1'b0, response_ok} << wr_q)) &
            ~({1'b0, block_used} << rd_q);
        if (block_used) rd_q <= ~rd_q;

        if (step) begin
          pulse_q <= symbol_end ? {PULSE_W{1'b0}} : pulse_q + {{(PULSE_W - 2) {1'b0}}, 2'd2};
          if (symbol_end) symbol_q <= symbol_q + 1'b1;
          if (last_step) gen_done_q <= 1'b1;
          if (!dir_tx) begin
            sts_coef[pulse_q] <= pol0;
            if (second) sts_coef[pulse_q+1'b1] <= pol1;
            if (symbol_end) sts_coef_vld <= 1'b1;
          end
        end

        fifo_q <= fifo_next;
        fifo_count_q <= fifo_count_next;

        if (take) begin
          sts_coef_vld <= 1'b0;
          taken_q <= taken_q + 1'b1;
        end

        if (tx_finished || rx_finished) busy <= 1'b0;
      end

      if (arm) begin
        busy <= (n_sts != 0);
        dir_tx <= arm_tx;
        n_sts_q <= n_sts;
        block_vld_q <= 2'b00;
        rd_q <= 1'b0;
        wr_q <= 1'b0;
        pulse_q <= {PULSE_W{1'b0}};
        symbol_q <= {NPL_FRM_NSTS_W{1'b0}};
        taken_q <= {NPL_FRM_NSTS_W{1'b0}};
        gen_done_q <= 1'b0;
        fifo_count_q <= {FIFO_COUNT_W{1'b0}};
        sts_coef_vld <= 1'b0;
      end
    end
  end

endmodule
