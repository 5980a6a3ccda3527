module npl_rrc_tof (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tof_start,
    input  wire [31:0] tof_ra,
    input  wire [31:0] tof_rb,
    input  wire [31:0] tof_da,
    input  wire [31:0] tof_db,
    input  wire        tof_abort,
    output wire        tof_busy,
    output wire        tof_done,
    output wire [31:0] tof_value
);

  localparam INTERVAL_W = 32;
  localparam PROD_W = 2 * INTERVAL_W;
  localparam TRIPLE_W = INTERVAL_W + 2;
  localparam DENOMINATOR_W = INTERVAL_W + 2;
  localparam FRAC_BITS = 4;
  localparam QUOTIENT_W = INTERVAL_W - 1;
  localparam MUL_STEPS = INTERVAL_W / 2;
  localparam COUNT_W = 5;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_SETUP = 3'd1;
  localparam [2:0] PH_MUL = 3'd2;
  localparam [2:0] PH_SUB_LO = 3'd3;
  localparam [2:0] PH_SUB_HI = 3'd4;
  localparam [2:0] PH_DIV = 3'd5;

  localparam integer MUL_LAST_N = MUL_STEPS - 1;
  localparam [COUNT_W-1:0] MUL_LAST = MUL_LAST_N[COUNT_W-1:0];
  localparam [INTERVAL_W-1:0] TOF_MAX = {1'b0, {(INTERVAL_W - 1) {1'b1}}};
  localparam [INTERVAL_W-1:0] TOF_MIN = {1'b1, {(INTERVAL_W - 1) {1'b0}}};

  // control
  reg  [              2:0] phase_q;
  reg  [      COUNT_W-1:0] count_q;
  reg                      done_q;
  wire                     step_last;

  // operands and products, Rb and Db shift out as the low product halves shift in
  reg  [   INTERVAL_W-1:0] ra_q;
  reg  [   INTERVAL_W-1:0] rb_q;
  reg  [   INTERVAL_W-1:0] da_q;
  reg  [   INTERVAL_W-1:0] db_q;
  reg  [     TRIPLE_W-1:0] ra3_q;
  reg  [     TRIPLE_W-1:0] da3_q;
  reg  [   INTERVAL_W-1:0] acc_r_q;
  reg  [   INTERVAL_W-1:0] acc_d_q;
  reg  [     INTERVAL_W:0] sum_r_q;
  reg  [     INTERVAL_W:0] sum_d_q;
  reg                      denominator_zero_q;
  reg  [     TRIPLE_W-1:0] part_r;
  reg  [     TRIPLE_W-1:0] part_d;
  wire [     TRIPLE_W-1:0] mac_r;
  wire [     TRIPLE_W-1:0] mac_d;

  // numerator sign and magnitude
  reg  [     INTERVAL_W:0] lo_pos_q;
  reg  [     INTERVAL_W:0] lo_neg_q;
  reg  [     INTERVAL_W:0] hi_pos_q;
  reg  [     INTERVAL_W:0] hi_pos_borrow_q;
  reg  [   INTERVAL_W-1:0] hi_neg_q;
  reg  [   INTERVAL_W-1:0] hi_neg_borrow_q;
  wire [     INTERVAL_W:0] hi_pos;
  wire [   INTERVAL_W-1:0] hi_neg;
  wire [       PROD_W-1:0] magnitude;
  reg                      negative_q;

  // divider
  reg  [DENOMINATOR_W-1:0] denominator_q;
  // the exchange reads done alone, busy only mirrors the phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     div_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     div_done;
  wire                     div_over;
  wire [   QUOTIENT_W-1:0] div_quo;
  reg  [   INTERVAL_W-1:0] tof_q;
  wire [   INTERVAL_W-1:0] quotient_ext;

  assign step_last = (count_q == MUL_LAST);

  // radix-4 digit times the multiplicand
  always @(*) begin
    case (rb_q[1:0])
      2'd0: part_r = {TRIPLE_W{1'b0}};
      2'd1: part_r = {2'b00, ra_q};
      2'd2: part_r = {1'b0, ra_q, 1'b0};
      default: part_r = ra3_q;
    endcase
    case (db_q[1:0])
      2'd0: part_d = {TRIPLE_W{1'b0}};
      2'd1: part_d = {2'b00, da_q};
      2'd2: part_d = {1'b0, da_q, 1'b0};
      default: part_d = da3_q;
    endcase
  end

  assign mac_r = {2'b00, acc_r_q} + part_r;
  assign mac_d = {2'b00, acc_d_q} + part_d;

  // high halves of both differences, formed for either borrow of the low halves and
  // selected once the borrows are known
  assign hi_pos = lo_pos_q[INTERVAL_W] ? hi_pos_borrow_q : hi_pos_q;
  assign hi_neg = lo_neg_q[INTERVAL_W] ? hi_neg_borrow_q : hi_neg_q;
  assign magnitude = hi_pos[INTERVAL_W] ? {hi_neg, lo_neg_q[INTERVAL_W-1:0]} :
      {hi_pos[INTERVAL_W-1:0], lo_pos_q[INTERVAL_W-1:0]};

  // The magnitude shifted left by the fraction bits is the dividend. The divider's first
  // step compares its upper bits with the denominator, so an over result is a quotient
  // of 2^31 or more, which saturates.
  npl_div #(
      .NUM_W(PROD_W + FRAC_BITS),
      .DEN_W(DENOMINATOR_W),
      .QUO_W(QUOTIENT_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(phase_q == PH_SUB_HI),
      .div_abort(tof_abort),
      .div_num  ({magnitude, {FRAC_BITS{1'b0}}}),
      .div_den  (denominator_q),
      .div_busy (div_busy),
      .div_done (div_done),
      .div_over (div_over),
      .div_quo  (div_quo)
  );

  assign quotient_ext = {1'b0, div_quo};

  // The differences are formed in every cycle, because their operands hold still from
  // the end of the products until the magnitude is taken, and synthesis then shares no
  // adder of another phase with them behind a select.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_pos_q <= {(INTERVAL_W + 1) {1'b0}};
      lo_neg_q <= {(INTERVAL_W + 1) {1'b0}};
      hi_pos_q <= {(INTERVAL_W + 1) {1'b0}};
      hi_pos_borrow_q <= {(INTERVAL_W + 1) {1'b0}};
      hi_neg_q <= {INTERVAL_W{1'b0}};
      hi_neg_borrow_q <= {INTERVAL_W{1'b0}};
    end else begin
      lo_pos_q <= {1'b0, rb_q} - {1'b0, db_q};
      lo_neg_q <= {1'b0, db_q} - {1'b0, rb_q};
      hi_pos_q <= {1'b0, acc_r_q} - {1'b0, acc_d_q};
      hi_pos_borrow_q <= {1'b0, acc_r_q} + {1'b1, ~acc_d_q};
      hi_neg_q <= acc_d_q - acc_r_q;
      hi_neg_borrow_q <= acc_d_q + ~acc_r_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      count_q <= {COUNT_W{1'b0}};
      done_q <= 1'b0;
      ra3_q <= {TRIPLE_W{1'b0}};
      da3_q <= {TRIPLE_W{1'b0}};
      denominator_q <= {DENOMINATOR_W{1'b0}};
      ra_q <= {INTERVAL_W{1'b0}};
      rb_q <= {INTERVAL_W{1'b0}};
      da_q <= {INTERVAL_W{1'b0}};
      db_q <= {INTERVAL_W{1'b0}};
      acc_r_q <= {INTERVAL_W{1'b0}};
      acc_d_q <= {INTERVAL_W{1'b0}};
      sum_r_q <= {(INTERVAL_W + 1) {1'b0}};
      sum_d_q <= {(INTERVAL_W + 1) {1'b0}};
      denominator_zero_q <= 1'b0;
      negative_q <= 1'b0;
      tof_q <= {INTERVAL_W{1'b0}};
    end else if (tof_abort) begin
      phase_q <= PH_IDLE;
      count_q <= {COUNT_W{1'b0}};
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (phase_q)
        PH_IDLE: begin
          if (tof_start) begin
            phase_q <= PH_SETUP;
            ra_q <= tof_ra;
            rb_q <= tof_rb;
            da_q <= tof_da;
            db_q <= tof_db;
          end
        end

        PH_SETUP: begin
          phase_q <= PH_MUL;
          count_q <= {COUNT_W{1'b0}};
          ra3_q <= {2'b00, ra_q} + {1'b0, ra_q, 1'b0};
          da3_q <= {2'b00, da_q} + {1'b0, da_q, 1'b0};
          sum_r_q <= {1'b0, ra_q} + {1'b0, rb_q};
          sum_d_q <= {1'b0, da_q} + {1'b0, db_q};
          denominator_zero_q <= ~|{ra_q, rb_q, da_q, db_q};
          acc_r_q <= {INTERVAL_W{1'b0}};
          acc_d_q <= {INTERVAL_W{1'b0}};
        end

        PH_MUL: begin
          acc_r_q <= mac_r[TRIPLE_W-1:2];
          acc_d_q <= mac_d[TRIPLE_W-1:2];
          rb_q <= {mac_r[1:0], rb_q[INTERVAL_W-1:2]};
          db_q <= {mac_d[1:0], db_q[INTERVAL_W-1:2]};
          denominator_q <= {1'b0, sum_r_q} + {1'b0, sum_d_q};
          count_q <= count_q + 1'b1;
          if (step_last) phase_q <= PH_SUB_LO;
        end

        PH_SUB_LO: begin
          phase_q <= PH_SUB_HI;
        end

        PH_SUB_HI: begin
          phase_q <= PH_DIV;
          negative_q <= hi_pos[INTERVAL_W];
        end

        PH_DIV: begin
          if (div_done) begin
            phase_q <= PH_IDLE;
            done_q <= 1'b1;
            if (denominator_zero_q) tof_q <= {INTERVAL_W{1'b0}};
            else if (div_over) tof_q <= negative_q ? TOF_MIN : TOF_MAX;
            else tof_q <= negative_q ? (~quotient_ext + 1'b1) : quotient_ext;
          end
        end

        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  assign tof_busy  = (phase_q != PH_IDLE);
  assign tof_done  = done_q;
  assign tof_value = tof_q;

endmodule
